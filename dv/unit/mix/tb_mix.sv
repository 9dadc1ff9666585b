`timescale 1ns / 1ps
// Unit testbench of tba_mix against a real-arithmetic model of the NCO, gain, gated sum and delay.
module tb_mix;
  import tba_pkg::*;

  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned PRE = 7;  // samples between the lock and the first frame marker
  localparam real TWO_PI = 6.283185307179586;
  localparam real PHASE_MOD = 4294967296.0;
  localparam real NCO_ERR = 4.0e-5;  // allowed complex error of e^(j phase), relative
  localparam real ROUND_ERR = 0.6;  // final rounding plus the 2^-17 truncation, LSB

  typedef struct {
    real re;
    real im;
    bit  gate;
    bit  sof;
    real bound;
  } expect_t;

  typedef struct {
    bit [N_CAR-1:0][31:0] freq;
    bit [N_STREAM-1:0][15:0] gain;
    bit [N_ANT-1:0][5:0] delay;
  } bank_t;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      lock = 1'b0;
  cfg_t      cfg;
  duc_beat_t beat;
  ant_beat_t out_beat;
  evt_t      evt;

  always #1 clk = ~clk;

  tba_mix u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_lock (lock),
      .i_cfg  (cfg),
      .i_beat (beat),
      .o_beat (out_beat),
      .o_evt  (evt)
  );

  // TEST KNOBS
  string test_name;
  int n_frames;
  int frame_len;
  int n_runs;
  bit exact;  // zero frequency and unit gains, so the output must match exactly
  int amp;
  int gate_pct;

  // MODEL STATE
  expect_t exp_map[N_ANT][int];
  bank_t cur_bank;
  bit running;  // phase advancing since the first marker
  bit [31:0] phase_acc[N_CAR];
  int step;
  int sent_ant[$];
  int sent_step[$];
  bit sent_valid[$];

  // RESULTS
  int errors = 0;
  int checked = 0;
  int live = 0;
  int sat_expected = 0;
  int sat_seen = 0;
  int sat_unsure = 0;
  real worst = 0.0;
  real err_pow = 0.0;
  real sig_pow = 0.0;
  int cycles = 0;

  // NCO PROBE
  real nco_worst = 0.0;
  real nco_err_pow = 0.0;
  int nco_count = 0;
  bit [31:0] phase_hist[8];

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "tb_mix: watchdog after %0d cycles", cycles);
  end

  // The sine and cosine outputs follow the accumulator by seven cycles
  always @(posedge clk) begin
    real c_ref;
    real s_ref;
    real e;
    for (int k = 7; k > 0; k--) phase_hist[k] = phase_hist[k-1];
    phase_hist[0] = u_dut.phase_r[0];
    if (rst_n && cycles > 20) begin
      c_ref = $cos(TWO_PI * real'(phase_hist[7]) / PHASE_MOD) * 65536.0;
      s_ref = $sin(TWO_PI * real'(phase_hist[7]) / PHASE_MOD) * 65536.0;
      e = (real'(u_dut.cos_val[0]) - c_ref) ** 2 + (real'(u_dut.sin_val[0]) - s_ref) ** 2;
      nco_err_pow += e;
      nco_count++;
      if ($sqrt(e) > nco_worst) nco_worst = $sqrt(e);
    end
  end

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bank_t random_bank(int n);
    bank_t b;
    for (int c = 0; c < N_CAR; c++) b.freq[c] = exact ? 32'd0 : $urandom();
    for (int s = 0; s < N_STREAM; s++) begin
      if (exact) b.gain[s] = 16'd32768;
      else if (test_name == "saturation") b.gain[s] = 16'(rand_range(40000, 65535));
      else b.gain[s] = 16'(rand_range(0, 65535));
    end
    for (int a = 0; a < N_ANT; a++) begin
      case ($urandom_range(
          5
      ))
        0: b.delay[a] = 6'd0;
        1: b.delay[a] = 6'd63;
        2: b.delay[a] = 6'(rand_range(0, 3));
        default: b.delay[a] = 6'($urandom_range(63));
      endcase
      if (test_name == "nodelay") b.delay[a] = 6'd0;
    end
    if (n == 0 && test_name == "delay") b.delay = '0;
    return b;
  endfunction

  function automatic void apply_bank(bank_t b);
    cfg.nco_freq  = b.freq;
    cfg.gain      = b.gain;
    cfg.ant_delay = b.delay;
  endfunction

  function automatic int rand_sample();
    int v;
    v = rand_range(-amp, amp);
    if ($urandom_range(99) == 0) v = ($urandom_range(1) == 1) ? 32767 : -32768;
    return v;
  endfunction

  // Model of one input beat: rotate, scale, gate and sum, then place the
  // result at step + delay of its own frame (a later sample wins a step)
  function automatic void model_beat(int a, cplx16_t x[N_CAR], bit [N_CAR-1:0] gate, bit sof);
    expect_t e;
    real     phi;
    real     g;
    e.re = 0.0;
    e.im = 0.0;
    e.bound = ROUND_ERR;
    for (int c = 0; c < N_CAR; c++) begin
      if (!gate[c]) continue;
      phi = TWO_PI * real'(phase_acc[c]) / PHASE_MOD;
      g   = real'(cur_bank.gain[2*a+c]) / 32768.0;
      e.re += g * (real'(x[c].i) * $cos(phi) - real'(x[c].q) * $sin(phi));
      e.im += g * (real'(x[c].i) * $sin(phi) + real'(x[c].q) * $cos(phi));
      e.bound += g * NCO_ERR * $sqrt(real'(x[c].i) ** 2 + real'(x[c].q) ** 2);
    end
    if (exact) e.bound = 0.0;
    e.gate = |gate;
    e.sof = sof;
    exp_map[a][step+int'(cur_bank.delay[a])] = e;
  endfunction

  function automatic int round_half_up(real v);
    return int'($floor(v + 0.5));
  endfunction

  function automatic int clamp(int v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
  endfunction

  // OUTPUT CHECK
  int pending_sat = 0;

  always @(posedge clk) begin
    int      a;
    int      n;
    bit      v;
    expect_t e;
    int      ri;
    int      rq;
    real     di;
    real     dq;
    bit      sure;
    bit      will_sat;
    if (rst_n && sent_valid.size() > MIX_LAT) begin
      v = sent_valid.pop_front();
      a = sent_ant.pop_front();
      n = sent_step.pop_front();
      if (out_beat.valid !== v) begin
        errors++;
        $error("tb_mix: valid %b, expected %b", out_beat.valid, v);
      end else if (v) begin
        if (out_beat.ant != 2'(a)) begin
          errors++;
          $error("tb_mix: antenna %0d, expected %0d", out_beat.ant, a);
        end
        if (exp_map[a].exists(n)) begin
          e = exp_map[a][n];
          exp_map[a].delete(n);
        end else begin
          e = '{re: 0.0, im: 0.0, gate: 1'b0, sof: 1'b0, bound: 0.0};
        end
        checked++;
        if (out_beat.gate !== e.gate || out_beat.sof !== e.sof) begin
          errors++;
          $error("tb_mix: antenna %0d step %0d gate/sof %b%b, expected %b%b", a, n, out_beat.gate,
                 out_beat.sof, e.gate, e.sof);
        end
        ri = clamp(round_half_up(e.re));
        rq = clamp(round_half_up(e.im));
        di = real'(out_beat.iq.i) - ((ri == round_half_up(e.re)) ? e.re : real'(ri));
        dq = real'(out_beat.iq.q) - ((rq == round_half_up(e.im)) ? e.im : real'(rq));
        if (exact) begin
          di = real'(out_beat.iq.i - ri);
          dq = real'(out_beat.iq.q - rq);
        end
        if (di < 0) di = -di;
        if (dq < 0) dq = -dq;
        if (di > worst) worst = di;
        if (dq > worst) worst = dq;
        if (di > e.bound || dq > e.bound) begin
          errors++;
          $error("tb_mix: antenna %0d step %0d got (%0d,%0d), model (%f,%f)", a, n, out_beat.iq.i,
                 out_beat.iq.q, e.re, e.im);
        end
        if (e.gate) begin
          live++;
          if (ri == round_half_up(e.re) && rq == round_half_up(e.im)) begin
            err_pow += (real'(out_beat.iq.i) - e.re) ** 2 + (real'(out_beat.iq.q) - e.im) ** 2;
            sig_pow += e.re ** 2 + e.im ** 2;
          end
        end
      end
    end
  end

  // Saturation events are checked against the undelayed model, counted where
  // the rounded value is clearly inside or outside the range
  function automatic bit clearly(real v, output bit over);
    real mag;
    mag  = (v < 0.0) ? -v - 32768.0 : v - 32767.0;
    over = mag > 0.0;
    return (mag > 2.0) || (mag < -2.0);
  endfunction

  always @(posedge clk) begin
    if (rst_n && evt.sat_mix) sat_seen++;
  end

  // STIMULUS
  task automatic send_idle(int n);
    repeat (n) begin
      @(negedge clk);
      beat = '0;
      sent_valid.push_back(1'b0);
      sent_ant.push_back(0);
      sent_step.push_back(0);
    end
  endtask

  task automatic send_sample(bit sof, bit [N_ANT-1:0][N_CAR-1:0] gates);
    cplx16_t x       [N_CAR];
    real     pi_sum;
    real     pq_sum;
    bit      over_i;
    bit      over_q;
    bit      clear_i;
    bit      clear_q;
    for (int a = 0; a < N_ANT; a++) begin
      @(negedge clk);
      for (int c = 0; c < N_CAR; c++) begin
        x[c].i = 16'(rand_sample());
        x[c].q = 16'(rand_sample());
      end
      beat.valid = 1'b1;
      beat.ant   = 2'(a);
      beat.gate  = gates[a];
      beat.sof   = sof;
      beat.iq[0] = x[0];
      beat.iq[1] = x[1];
      if (sof && a == 0) begin
        running = 1'b1;
      end
      if (sof) begin
        if ($test$plusargs("debug"))
          $display(
              "tb_mix: step %0d antenna %0d delay %0d -> %0d",
              step,
              a,
              cur_bank.delay[a],
              cfg.ant_delay[a]
          );
        cur_bank.gain[2*a+:2] = cfg.gain[2*a+:2];
        cur_bank.delay[a] = cfg.ant_delay[a];
        if (a == 0) cur_bank.freq = cfg.nco_freq;
      end
      model_beat(a, x, gates[a], sof);
      begin
        expect_t e;
        e.re = 0.0;
        e.im = 0.0;
        for (int c = 0; c < N_CAR; c++) begin
          real phi;
          real g;
          if (!gates[a][c]) continue;
          phi = TWO_PI * real'(phase_acc[c]) / PHASE_MOD;
          g   = real'(cur_bank.gain[2*a+c]) / 32768.0;
          e.re += g * (real'(x[c].i) * $cos(phi) - real'(x[c].q) * $sin(phi));
          e.im += g * (real'(x[c].i) * $sin(phi) + real'(x[c].q) * $cos(phi));
        end
        clear_i = clearly(real'(round_half_up(e.re)), over_i);
        clear_q = clearly(real'(round_half_up(e.im)), over_q);
        if ((clear_i || over_i) && (clear_q || over_q) && (over_i || over_q)) sat_expected++;
        else if (!(clear_i && clear_q) && !(over_i || over_q)) sat_unsure++;
        else if (over_i || over_q) sat_unsure++;
      end
      sent_valid.push_back(1'b1);
      sent_ant.push_back(a);
      sent_step.push_back(step);
    end
    if (running) begin
      for (int c = 0; c < N_CAR; c++) phase_acc[c] += cur_bank.freq[c];
    end
    step++;
  endtask

  task automatic start_lock();
    @(negedge clk);
    lock = 1'b1;
    @(negedge clk);
    lock = 1'b0;
    running = 1'b0;
    step = 0;
    for (int c = 0; c < N_CAR; c++) phase_acc[c] = '0;
    for (int a = 0; a < N_ANT; a++) exp_map[a].delete();
  endtask

  task automatic run_stream(int run);
    bank_t banks[];
    bit [N_ANT-1:0][N_CAR-1:0] gates;
    banks = new[n_frames];
    for (int f = 0; f < n_frames; f++) banks[f] = random_bank(f + run);
    if (run == 0) begin
      apply_bank(banks[0]);
      cur_bank = banks[0];
    end
    gates = '1;
    for (int k = 0; k < PRE; k++) send_sample(1'b0, gates);
    for (int f = 0; f < n_frames; f++) begin
      for (int m = 0; m < frame_len; m++) begin
        // the next bank is loaded a few samples before its marker
        if (m == frame_len - 5 && f + 1 < n_frames) apply_bank(banks[f+1]);
        if (m % 16 == 0) begin
          for (int a = 0; a < N_ANT; a++) begin
            for (int c = 0; c < N_CAR; c++) gates[a][c] = ($urandom_range(99) < gate_pct);
          end
        end
        send_sample(m == 0, gates);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("frames=%d", n_frames)) n_frames = 12;
    if (!$value$plusargs("frame_len=%d", frame_len)) frame_len = 160;
    if (!$value$plusargs("runs=%d", n_runs)) n_runs = 1;
    exact = (test_name == "delay");
    amp   = (test_name == "saturation") ? 32767 : 12000;
    if (exact) amp = 8191;
    gate_pct = (test_name == "delay") ? 70 : 85;
    cfg = '0;
    beat = '0;
    step = 0;
    running = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int run = 0; run < n_runs; run++) begin
      send_idle(6);
      start_lock();
      send_idle(3);
      run_stream(run);
      send_idle(MIX_LAT + 70);
    end
    repeat (4) @(negedge clk);

    $display("tb_mix: %s checked %0d beats (%0d with an open gate), worst error %.3f LSB",
             test_name, checked, live, worst);
    if (sig_pow > 0.0 && err_pow > 0.0) begin
      $display("tb_mix: output error %.1f dB below the signal", 10.0 * $log10(sig_pow / err_pow));
    end
    if (nco_count > 0) begin
      $display(
          "tb_mix: NCO over %0d phases: worst error %.3f LSB of 2^-16 (%.1f dBc), rms %.3f LSB (spur bound %.1f dBc)",
          nco_count, nco_worst, 20.0 * $log10(nco_worst / 65536.0), $sqrt(nco_err_pow / nco_count),
          20.0 * $log10($sqrt(nco_err_pow / nco_count) / 65536.0));
      if (nco_worst / 65536.0 > 1.0e-4) begin
        errors++;
        $error("tb_mix: NCO error above -80 dBc");
      end
    end
    $display("tb_mix: saturation events %0d, clearly expected %0d, borderline %0d", sat_seen,
             sat_expected, sat_unsure);
    if (sat_seen < sat_expected || sat_seen > sat_expected + sat_unsure) begin
      errors++;
      $error("tb_mix: saturation count %0d outside [%0d, %0d]", sat_seen, sat_expected,
             sat_expected + sat_unsure);
    end
    if (checked < n_runs * (n_frames * frame_len + PRE) * N_ANT) begin
      errors++;
      $error("tb_mix: only %0d beats checked", checked);
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
