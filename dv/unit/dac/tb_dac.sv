`timescale 1ns / 1ps
// Unit testbench of tba_dac: port slots, gating and exact meters against a model.
module tb_dac;
  import tba_pkg::*;

  localparam int unsigned WATCHDOG = 3000000;
  localparam int unsigned METER_STAGE = 4;  // cycles from tba_dac input to the meter registers

  typedef struct {
    longint power;
    longint acc;
    int     count;
    longint peak;
    longint clip;
    int     log2;
    int     level;
    bit     seen;
  } meter_model_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  cfg_t                        cfg;
  ant_beat_t                   beat;
  logic                        dac_valid;
  logic      [N_ANT-1:0][31:0] dac_iq;
  meter_t    [N_ANT-1:0]       meter;
  logic      [N_ANT-1:0]       clr_peak = '0;
  logic      [N_ANT-1:0]       clr_clip = '0;
  evt_t                        evt;

  always #1 clk = ~clk;

  tba_dac u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_beat          (beat),
      .o_dac_valid     (dac_valid),
      .o_dac_iq        (dac_iq),
      .o_meter         (meter),
      .i_meter_clr_peak(clr_peak),
      .i_meter_clr_clip(clr_clip),
      .o_evt           (evt)
  );

  string                          test_name;
  int                             n_samples;
  int                             errors = 0;
  int                             cycles = 0;
  int                             port_checked = 0;
  int                             port_nonzero = 0;
  int                             windows = 0;
  int                             clips = 0;
  int                             sat_seen = 0;
  int                             sat_expected = 0;
  meter_model_t                   model            [N_ANT];
  ant_beat_t                      in_hist          [    8];
  logic         [N_ANT-1:0]       clr_peak_d;
  logic         [N_ANT-1:0]       clr_clip_d;

  // Expected port word per cycle, from the last four input beats
  bit                             exp_valid        [    $];
  bit           [N_ANT-1:0][31:0] exp_iq           [    $];

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "tb_dac: watchdog after %0d cycles", cycles);
  end

  function automatic longint mag(cplx16_t x, bit gate);
    longint i;
    longint q;
    if (!gate) return 0;
    i = longint'(x.i);
    q = longint'(x.q);
    return i * i + q * q;
  endfunction

  function automatic bit clipped(cplx16_t x, bit gate, int level);
    int i;
    int q;
    if (!gate) return level == 0;
    i = int'(x.i);
    q = int'(x.q);
    if (i < 0) i = -i;
    if (q < 0) q = -q;
    return (i >= level) || (q >= level);
  endfunction

  // PORT MODEL: a port word leaves two cycles after antenna 3 of a full group
  always @(posedge clk) begin
    bit ok;
    bit [N_ANT-1:0][31:0] word;
    for (int k = 7; k > 0; k--) in_hist[k] = in_hist[k-1];
    in_hist[0] = beat;
    ok = 1'b1;
    for (int a = 0; a < N_ANT; a++) begin
      ok &= in_hist[3-a].valid && in_hist[3-a].ant == 2'(a);
      word[a] = in_hist[3-a].gate ? in_hist[3-a].iq : 32'd0;
    end
    exp_valid.push_back(rst_n && ok);
    exp_iq.push_back(word);
    if (exp_valid.size() > 2) begin
      bit v;
      bit [N_ANT-1:0][31:0] w;
      v = exp_valid.pop_front();
      w = exp_iq.pop_front();
      if (rst_n) begin
        if (dac_valid !== v) begin
          errors++;
          $error("tb_dac: o_dac_valid %b, expected %b at cycle %0d", dac_valid, v, cycles);
        end else if (v) begin
          port_checked++;
          if (w != '0) port_nonzero++;
          if (dac_iq !== w) begin
            errors++;
            $error("tb_dac: port word %h, expected %h", dac_iq, w);
          end
        end
      end
    end
  end

  // METER MODEL, run on the beat that reaches the meter registers in this cycle
  always @(posedge clk) begin
    ant_beat_t b;
    int        a;
    longint    m;
    bit        c;
    int        last;
    b = in_hist[METER_STAGE];
    if (!rst_n) begin
      for (int k = 0; k < N_ANT; k++) begin
        model[k] = '{
            power: 0,
            acc: 0,
            count: 0,
            peak: 0,
            clip: 0,
            log2: 0,
            level: 0,
            seen: 0
        };
      end
    end else begin
      // compare what the registers held before this edge
      for (int k = 0; k < N_ANT; k++) begin
        if (meter[k].power !== 48'(model[k].power) || meter[k].peak !== 32'(model[k].peak)
            || meter[k].clip !== 32'(model[k].clip)) begin
          errors++;
          $error("tb_dac: antenna %0d meters %0d/%0d/%0d, model %0d/%0d/%0d", k, meter[k].power,
                 meter[k].peak, meter[k].clip, model[k].power, model[k].peak, model[k].clip);
        end
      end
      a = b.ant;
      if (b.valid && b.sof) begin
        model[a].seen  = 1'b1;
        model[a].log2  = cfg.meter_log2;
        model[a].level = cfg.clip_level;
      end
      m = mag(b.iq, b.gate);
      c = clipped(b.iq, b.gate, model[a].seen ? model[a].level : int'(cfg.clip_level));
      for (int k = 0; k < N_ANT; k++) begin
        bit upd;
        upd = b.valid && a == k;
        if (clr_peak[k]) model[k].peak = upd ? m : 0;
        else if (upd && m > model[k].peak) model[k].peak = m;
        if (clr_clip[k]) model[k].clip = (upd && c) ? 1 : 0;
        else if (upd && c && model[k].clip < 64'hFFFF_FFFF) model[k].clip++;
      end
      if (b.valid) begin
        if (c) sat_expected++;
        if (c) clips++;
        if (b.sof) begin
          model[a].acc   = 0;
          model[a].count = 0;
        end
        last = model[a].seen ? model[a].log2 : int'(cfg.meter_log2);
        if (last > 16) last = 16;
        model[a].acc += m;
        model[a].count++;
        if (model[a].count >= (1 << last)) begin
          model[a].power = model[a].acc;
          model[a].acc   = 0;
          model[a].count = 0;
          windows++;
        end
      end
    end
    if (rst_n && evt.sat_dac) sat_seen++;
  end

  // STIMULUS
  function automatic cplx16_t random_sample();
    cplx16_t x;
    int      kind;
    kind = $urandom_range(9);
    x.i  = 16'($urandom());
    x.q  = 16'($urandom());
    if (kind == 0) begin
      x.i = ($urandom_range(1) == 1) ? 16'sh7FFF : -16'sh8000;
      x.q = -16'sh8000;
    end else if (kind < 6) begin
      x.i = x.i >>> 3;
      x.q = x.q >>> 3;
    end
    return x;
  endfunction

  task automatic new_bank();
    case ($urandom_range(
        3
    ))
      0: cfg.meter_log2 = 5'($urandom_range(31));
      default: cfg.meter_log2 = 5'($urandom_range(6));
    endcase
    if (test_name == "window16") cfg.meter_log2 = 5'd16;
    cfg.clip_level = ($urandom_range(9) == 0) ? 16'($urandom()) : 16'($urandom_range(2000, 20000));
    if ($urandom_range(19) == 0) cfg.clip_level = 16'd0;
  endtask

  task automatic send_sample(bit sof, bit [N_ANT-1:0] gates);
    for (int a = 0; a < N_ANT; a++) begin
      @(negedge clk);
      beat.valid = 1'b1;
      beat.ant   = 2'(a);
      beat.gate  = gates[a];
      beat.sof   = sof;
      beat.iq    = random_sample();
      clr_peak   = '0;
      clr_clip   = '0;
      if ($urandom_range(40) == 0) clr_peak = 4'($urandom());
      if ($urandom_range(40) == 0) clr_clip = 4'($urandom());
    end
  endtask

  task automatic send_idle(int n);
    repeat (n) begin
      @(negedge clk);
      beat = '0;
      clr_peak = '0;
      clr_clip = '0;
    end
  endtask

  initial begin
    bit [N_ANT-1:0] gates;
    int frame_len;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("samples=%d", n_samples)) n_samples = 20000;
    frame_len = (test_name == "window16") ? 140000 : 700;
    cfg = '0;
    beat = '0;
    new_bank();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    send_idle(3);
    gates = '1;
    for (int n = 0; n < n_samples; n++) begin
      if (n % frame_len == frame_len - 3) new_bank();
      if (n % 32 == 0) gates = 4'($urandom());
      if (n % 32 == 0 && $urandom_range(3) != 0) gates = '1;
      send_sample(n % frame_len == 0, gates);
      // drains, a partial group and a restart in a new phase
      if (test_name == "gaps" && $urandom_range(200) == 0) begin
        send_idle($urandom_range(1, 9));
        for (int a = 0; a < $urandom_range(0, 3); a++) begin
          @(negedge clk);
          beat.valid = 1'b1;
          beat.ant = 2'(a);
          beat.gate = 1'b1;
          beat.sof = 1'b0;
          beat.iq = random_sample();
        end
        send_idle($urandom_range(1, 9));
      end
    end
    send_idle(12);
    $display("tb_dac: %s checked %0d port words (%0d non-zero), %0d windows, %0d clipped samples",
             test_name, port_checked, port_nonzero, windows, clips);
    $display("tb_dac: sat_dac events %0d, expected %0d", sat_seen, sat_expected);
    if (sat_seen != sat_expected) begin
      errors++;
      $error("tb_dac: sat_dac count mismatch");
    end
    if (port_checked < n_samples - 10 || windows == 0 || port_nonzero == 0) begin
      errors++;
      $error("tb_dac: too little was checked");
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
