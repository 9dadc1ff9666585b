`timescale 1ns / 1ps

// Unit testbench of tba_ddc: ADC beat sequences in, every stream sample captured for the model check.
module tb_ddc;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam int unsigned DDC_LAT = 146;  // ADC beat to stream 0's output beat of the same sample
  localparam int unsigned FRAME_LEN = 1024;  // ADC samples per frame in these runs
  localparam real PI = 3.14159265358979323846;
  localparam real ADC_RATE = 122.88e6;
  localparam longint unsigned WATCHDOG = 200000;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      lock = 1'b0;
  rx_cfg_t   cfg = '0;
  adc_beat_t beat = '0;
  rx_beat_t  out_beat;
  rx_evt_t   evt;

  always #1 clk = ~clk;

  tba_ddc u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_lock (lock),
      .i_cfg  (cfg),
      .i_beat (beat),
      .o_beat (out_beat),
      .o_evt  (evt)
  );

  // STIMULUS SETTINGS
  typedef enum int {
    WAVE_NOISE,
    WAVE_TONES,
    WAVE_EXTREME
  } wave_e;

  string  test_name;
  wave_e  wave = WAVE_NOISE;
  int     amplitude = 8000;
  real    tone_freq[N_ANT][3];  // Hz in the ADC band
  real    tone_amp[N_ANT][3];  // LSB
  bit     driving = 1'b0;
  bit     irregular = 1'b0;  // beat spacing of 3 to 6 cycles, unlocked only
  bit     aligned_now = 1'b0;
  int     next_idx = 0;
  longint sample_count = 0;  // beats presented since the start
  int     gap = 0;
  bit     cfg_pending = 1'b0;
  rx_cfg_t cfg_next = '0;
  bit     lock_req = 1'b0;  // lock at the next edge, or the next beat edge if lock_on_beat
  bit     lock_on_beat = 1'b0;
  int     lock_lead = 0;
  bit     release_req = 1'b0;  // end the reset at the next beat edge

  // BEAT DRIVER
  function automatic logic [31:0] adc_word(int a, longint n);
    int vi;
    int vq;
    case (wave)
      WAVE_TONES: begin
        real ri;
        real rq;
        ri = 0.0;
        rq = 0.0;
        for (int t = 0; t < 3; t++) begin
          real angle;
          angle = 2.0 * PI * tone_freq[a][t] / ADC_RATE * real'(n);
          ri += tone_amp[a][t] * $cos(angle);
          rq += tone_amp[a][t] * $sin(angle);
        end
        vi = $rtoi(ri + ((ri < 0) ? -0.5 : 0.5));
        vq = $rtoi(rq + ((rq < 0) ? -0.5 : 0.5));
      end
      WAVE_EXTREME: begin
        // Rails in runs, so the filters overshoot. Even antennas put them on I
        // and odd ones on Q, so each component saturates on its own.
        int rail;
        int quiet;
        rail  = ($urandom_range(3) == 0) ? -32768 : ((n / 3) % 2 == 0 ? 32767 : -32768);
        quiet = int'($urandom_range(4000)) - 2000;
        vi    = (a % 2 == 0) ? rail : quiet;
        vq    = (a % 2 == 0) ? quiet : rail;
      end
      default: begin
        vi = int'($urandom_range(2 * amplitude)) - amplitude;
        vq = int'($urandom_range(2 * amplitude)) - amplitude;
      end
    endcase
    if (vi > 32767) vi = 32767;
    if (vi < -32768) vi = -32768;
    if (vq > 32767) vq = 32767;
    if (vq < -32768) vq = -32768;
    return {16'(vq), 16'(vi)};
  endfunction

  always @(posedge clk) begin
    bit beat_edge;
    beat      <= '0;
    lock      <= 1'b0;
    beat_edge = driving && gap == 0;
    if (driving) begin
      if (gap == 0) begin
        adc_beat_t next;
        next.valid   = 1'b1;
        next.idx     = ADC_IDX_W'(next_idx);
        next.aligned = aligned_now;
        next.sof     = aligned_now && next_idx == 0;
        for (int a = 0; a < N_ANT; a++) next.iq[a] = adc_word(a, sample_count);
        beat <= next;
        if (next.sof && cfg_pending) begin
          cfg         <= cfg_next;
          cfg_pending = 1'b0;
        end
        next_idx = aligned_now ? (next_idx + 1) % FRAME_LEN : (next_idx + 1) % (1 << ADC_IDX_W);
        sample_count++;
        gap = irregular ? $urandom_range(5, 2) : 3;
      end else begin
        gap--;
      end
    end
    // A beat presented with the lock belongs to the time before it
    if (lock_req && (beat_edge || !lock_on_beat)) begin
      lock        <= 1'b1;
      lock_req    = 1'b0;
      aligned_now = 1'b1;
      next_idx    = (FRAME_LEN - lock_lead % FRAME_LEN) % FRAME_LEN;
    end
    if (release_req && beat_edge) begin
      rst_n       <= 1'b1;
      release_req = 1'b0;
    end
  end

  // CAPTURE AND CADENCE CHECK
  // Every line is stamped with the edge at which the unit samples it.
  longint unsigned edge_count = 0;
  int              fd = 0;
  int              errors = 0;
  int              outputs = 0;
  int              sat_count = 0;
  longint          last_out_edge = -1;
  int              last_out_stream = 0;
  longint          zero_edge = -1;  // latest beat with idx[1:0] = 0
  rx_cfg_t         cfg_logged = '0;
  bit              cfg_seen = 1'b0;
  bit              reset_seen = 1'b0;  // an edge with reset asserted has passed

  always @(posedge clk) begin
    edge_count++;
    if (fd != 0) begin
      if (!rst_n) $fdisplay(fd, "R %0d", edge_count);
      if (lock) $fdisplay(fd, "L %0d", edge_count);
      if (!cfg_seen || cfg.nco_freq != cfg_logged.nco_freq) begin
        $fdisplay(fd, "F %0d %0d %0d", edge_count, cfg.nco_freq[0], cfg.nco_freq[1]);
      end
      if (!cfg_seen || cfg.gain != cfg_logged.gain) begin
        $fwrite(fd, "G %0d", edge_count);
        for (int s = 0; s < N_STREAM; s++) $fwrite(fd, " %0d", cfg.gain[s]);
        $fwrite(fd, "\n");
      end
      cfg_logged = cfg;
      cfg_seen   = 1'b1;
      if (rst_n && beat.valid) begin
        int xi[N_ANT];
        int xq[N_ANT];
        for (int a = 0; a < N_ANT; a++) begin
          xi[a] = int'($signed(beat.iq[a][15:0]));
          xq[a] = int'($signed(beat.iq[a][31:16]));
        end
        $fdisplay(fd, "B %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", edge_count, beat.idx,
                  beat.sof, beat.aligned, xi[0], xq[0], xi[1], xq[1], xi[2], xq[2], xi[3], xq[3]);
        if (beat.idx[1:0] == 2'd0) zero_edge = longint'(edge_count);
      end
      if (reset_seen && out_beat.valid === 1'b1) begin
        $fdisplay(fd, "O %0d %0d %0d %0d %0d %0d %0d", edge_count, out_beat.stream, out_beat.sof,
                  out_beat.aligned, int'(out_beat.iq.i), int'(out_beat.iq.q), evt.sat_ddc);
      end else if (reset_seen && evt.sat_ddc === 1'b1) begin
        $fdisplay(fd, "S %0d", edge_count);
      end
    end

    if (reset_seen && rst_n && out_beat.valid === 1'b1 && out_beat.aligned === 1'b1) begin
      outputs++;
      if (evt.sat_ddc) sat_count++;
      if ($isunknown(out_beat) || $isunknown(evt)) begin
        errors++;
        $error("edge %0d: unknown bits on a valid output", edge_count);
      end
      // One beat every second cycle, streams in turn, at the fixed schedule phase
      if (last_out_edge >= 0 && longint'(edge_count) - last_out_edge == 2 &&
          out_beat.stream != STREAM_W'(last_out_stream + 1)) begin
        errors++;
        $error("edge %0d: stream %0d follows stream %0d", edge_count, out_beat.stream,
               last_out_stream);
      end
      if (last_out_edge >= 0 && longint'(edge_count) - last_out_edge == 1) begin
        errors++;
        $error("edge %0d: output beats in consecutive cycles", edge_count);
      end
      if (zero_edge >= 0 &&
          ((longint'(edge_count) - DDC_LAT - 2 * out_beat.stream - zero_edge) % 16) != 0) begin
        errors++;
        $error("edge %0d: stream %0d off its schedule phase", edge_count, out_beat.stream);
      end
      last_out_edge   = longint'(edge_count);
      last_out_stream = int'(out_beat.stream);
    end
    if (reset_seen && rst_n && evt !== '{sat_ddc: evt.sat_ddc, default: 1'b0}) begin
      errors++;
      $error("edge %0d: event other than DDC saturation", edge_count);
    end
    if (reset_seen && rst_n && evt.sat_ddc === 1'b1 && out_beat.valid !== 1'b1) begin
      errors++;
      $error("edge %0d: saturation event without an output beat", edge_count);
    end
    if (!rst_n) reset_seen = 1'b1;
    if (edge_count > WATCHDOG) $fatal(1, "RESULT: FAIL (watchdog)");
  end

  // SEQUENCE HELPERS
  task automatic wait_samples(longint count);
    longint target;
    target = sample_count + count;
    while (sample_count < target) @(posedge clk);
  endtask

  // Lock, with the first frame start `lead` ADC samples after the lock
  task automatic do_lock(int lead, bit on_beat = 1'b0);
    lock_lead    = lead;
    lock_on_beat = on_beat;
    lock_req     = 1'b1;
    while (lock_req) @(posedge clk);
  endtask

  // Settings that take effect at the next frame start
  task automatic commit(rx_cfg_t value);
    cfg_next    = value;
    cfg_pending = 1'b1;
  endtask

  function automatic logic [31:0] nco_word(real freq);
    real turns;
    turns = freq / ADC_RATE;
    turns = turns - $floor(turns);
    return 32'(longint'($floor(turns * 4294967296.0 + 0.5)));
  endfunction

  task automatic set_tones(real car0, real car1, real level);
    for (int a = 0; a < N_ANT; a++) begin
      tone_freq[a][0] = car0 + 1.0e6 * real'(a + 1) - 0.37e6;
      tone_freq[a][1] = car1 - 2.5e6 * real'(a) + 8.1e6;
      // Folds onto carrier 0's band at the second decimation
      tone_freq[a][2] = car0 + 30.72e6 + 0.45e6 * real'(a);
      tone_amp[a][0]  = level;
      tone_amp[a][1]  = level * 0.7;
      tone_amp[a][2]  = level * 0.9;
    end
  endtask

  task automatic start_beats(int first_idx);
    next_idx = first_idx;
    gap      = 0;
    driving  = 1'b1;
  endtask

  // TESTS
  initial begin
    string dir;
    rx_cfg_t base;

    if (!$value$plusargs("test=%s", test_name)) test_name = "tones";
    if ($value$plusargs("capture_dir=%s", dir) && dir != "") begin
      fd = $fopen({dir, "/ddc_capture.txt"}, "w");
      if (fd == 0) $fatal(1, "RESULT: FAIL (cannot write %s)", dir);
      $fdisplay(fd, "T %s %0d %0d", test_name, FRAME_LEN, DDC_LAT);
    end

    base = '0;
    base.nco_freq[0] = nco_word(-14.3e6);
    base.nco_freq[1] = nco_word(21.7e6);
    for (int s = 0; s < N_STREAM; s++) base.gain[s] = 16'(32768 - 1500 * s);
    cfg <= base;

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "tones": begin
        wave = WAVE_TONES;
        set_tones(-14.3e6, 21.7e6, 7000.0);
        start_beats(5);
        wait_samples(150);
        do_lock(301);
        wait_samples(3 * FRAME_LEN);
      end
      "random": begin
        wave      = WAVE_NOISE;
        amplitude = 32767;
        base.nco_freq[0] = 32'h8000_0001;
        base.nco_freq[1] = 32'h1234_5679;
        for (int s = 0; s < N_STREAM; s++) base.gain[s] = 16'($urandom_range(32768, 9000));
        cfg <= base;
        start_beats(2);
        wait_samples(90);
        do_lock(202);
        wait_samples(3 * FRAME_LEN);
      end
      "small": begin
        // Small samples, where the bound is within 0.15 LSB of the final rounding
        wave      = WAVE_NOISE;
        amplitude = 700;
        for (int s = 0; s < N_STREAM; s++) base.gain[s] = 16'd32768;
        cfg <= base;
        start_beats(3);
        wait_samples(77);
        do_lock(140);
        wait_samples(3 * FRAME_LEN);
      end
      "fullscale": begin
        wave = WAVE_EXTREME;
        base.nco_freq[0] = '0;
        base.nco_freq[1] = nco_word(61.44e6);
        for (int s = 0; s < N_STREAM; s++) base.gain[s] = (s % 3 == 0) ? 16'hFFFF : 16'd30000;
        cfg <= base;
        start_beats(0);
        wait_samples(64);
        do_lock(96);
        wait_samples(2 * FRAME_LEN);
      end
      "switch": begin
        // NCO words and gains change at the second frame start, gains alone at the next two
        rx_cfg_t second;
        rx_cfg_t third;
        wave = WAVE_TONES;
        set_tones(-14.3e6, 21.7e6, 6000.0);
        start_beats(1);
        wait_samples(40);
        do_lock(180);
        wait_samples(180 + FRAME_LEN / 2);
        second = base;
        second.nco_freq[0] = nco_word(-3.1e6);
        second.nco_freq[1] = nco_word(40.05e6);
        for (int s = 0; s < N_STREAM; s++) second.gain[s] = 16'(20000 + 2500 * s);
        commit(second);
        wait_samples(FRAME_LEN);
        third = second;
        for (int s = 0; s < N_STREAM; s++) third.gain[s] = 16'(45000 - 3000 * s);
        commit(third);
        wait_samples(FRAME_LEN + 200);
        third.gain[3] = 16'd12345;
        commit(third);
        wait_samples(FRAME_LEN + 200);
      end
      "lock": begin
        // Unlocked beats that wander, a lock whose beat counts as before it,
        // then a relock in mid-frame with another decimation phase
        wave      = WAVE_NOISE;
        amplitude = 12000;
        irregular = 1'b1;
        start_beats(7);
        wait_samples(30);
        irregular = 1'b0;
        wait_samples(60);
        do_lock(259, 1'b1);
        wait_samples(259 + FRAME_LEN + 333);
        do_lock(150);
        wait_samples(150 + FRAME_LEN + 100);
      end
      "reset": begin
        // Reset in mid-traffic, beats go on through it and resume at the first cycle after it
        wave      = WAVE_NOISE;
        amplitude = 20000;
        start_beats(0);
        wait_samples(50);
        do_lock(120);
        wait_samples(120 + 400);
        rst_n <= 1'b0;
        aligned_now = 1'b0;
        repeat (9) @(posedge clk);
        release_req = 1'b1;
        while (release_req) @(posedge clk);
        wait_samples(70);
        do_lock(90);
        wait_samples(90 + FRAME_LEN + 50);
      end
      default: $fatal(1, "RESULT: FAIL (unknown test %s)", test_name);
    endcase

    driving = 1'b0;
    repeat (DDC_LAT + 40) @(posedge clk);
    if (fd != 0) begin
      $fdisplay(fd, "X %0d", edge_count);
      $fclose(fd);
    end
    $display("tb_ddc %s: %0d output beats, %0d saturated", test_name, outputs, sat_count);
    if (outputs < 8 * 200) begin
      errors++;
      $error("only %0d output beats", outputs);
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
