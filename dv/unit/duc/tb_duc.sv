`timescale 1ns / 1ps
// Unit testbench of tba_duc against a real-arithmetic model of both half-band filters.
module tb_duc;
  import tba_pkg::*;

  localparam int unsigned N_IN = 320;  // input samples per stream after the frame start
  localparam int unsigned PRE = 24;  // input samples before the frame start
  localparam int unsigned TAIL = 40;
  localparam int unsigned WATCHDOG = 200000;
  localparam real BOUND = 0.6;  // LSB, final rounding plus HB1 rounding through HB2

  // Model coefficients, written from the specification table
  localparam int HB1_PAIRS = 6;
  localparam int HB2_PAIRS = 3;
  localparam int HB1[HB1_PAIRS] = '{81486, -22407, 9016, -3386, 1002, -181};
  localparam int HB2[HB2_PAIRS] = '{77601, -14067, 2008};
  localparam real COEF_SCALE = 131072.0;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      lock = 1'b0;
  bb_beat_t  beat = '0;
  duc_beat_t out_beat;
  evt_t      evt;

  always #1 clk = ~clk;

  tba_duc u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_lock (lock),
      .i_beat (beat),
      .o_beat (out_beat),
      .o_evt  (evt)
  );

  // STIMULUS STORE
  int     x_i                                                       [N_STREAM] [N_IN];
  int     x_q                                                       [N_STREAM] [N_IN];
  bit     x_gate                                                    [N_STREAM] [N_IN];
  bit     x_sof                                                     [    N_IN];
  int     errors = 0;
  int     checked = 0;
  int     nonzero = 0;
  real    worst = 0.0;
  real    err_power = 0.0;
  real    sig_power = 0.0;
  int     sat_expected = 0;
  int     sat_seen = 0;
  bit     running = 1'b0;
  bit     reset_seen = 1'b0;  // an edge with reset asserted has passed
  longint out_time = 0;
  bit     load_time = 1'b0;  // restart output time at the next edge
  int     pre_now = PRE;  // input samples between the lock and the frame start
  string  test_name;

  function automatic int floor_div(int a, int b);
    int q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic real x_at(int s, int n, bit quad);
    if (n < 0 || n >= N_IN) return 0.0;
    return quad ? real'(x_q[s][n]) : real'(x_i[s][n]);
  endfunction

  function automatic real u_at(int s, int p, bit quad);
    int  n;
    real acc;
    n = floor_div(p, 2);
    if (p - 2 * n == 0) return x_at(s, n, quad);
    acc = 0.0;
    for (int k = 1; k <= HB1_PAIRS; k++) begin
      acc += real'(HB1[k-1]) / COEF_SCALE * (x_at(s, n + 1 - k, quad) + x_at(s, n + k, quad));
    end
    return acc;
  endfunction

  function automatic real z_at(int s, int m, bit quad);
    int  p;
    real acc;
    p = floor_div(m, 2);
    if (m - 2 * p == 0) return u_at(s, p, quad);
    acc = 0.0;
    for (int k = 1; k <= HB2_PAIRS; k++) begin
      acc += real'(HB2[k-1]) / COEF_SCALE * (u_at(s, p + 1 - k, quad) + u_at(s, p + k, quad));
    end
    return acc;
  endfunction

  function automatic real clip(real v);
    if (v > 32767.0) return 32767.0;
    if (v < -32768.0) return -32768.0;
    return v;
  endfunction

  function automatic bit clips(real v);
    return (v >= 32767.5) || (v < -32768.5);
  endfunction

  // INPUT DRIVER
  // The beat of stream s, sample n is shown when out_time = 16n + 2s.
  always @(posedge clk) begin
    longint next_time;
    int     n;
    int     s;
    next_time = load_time ? -longint'(pre_now) * 16 - 8 : out_time + 1;
    beat <= '0;
    if (running && next_time[0] == 1'b0) begin
      s = int'(next_time[3:1]);
      n = int'(next_time >>> 4);
      beat.valid  <= 1'b1;
      beat.stream <= STREAM_W'(s);
      if (n >= 0 && n < N_IN) begin
        beat.iq.i <= 16'(x_i[s][n]);
        beat.iq.q <= 16'(x_q[s][n]);
        beat.gate <= x_gate[s][n];
        beat.sof  <= x_sof[n];
      end
    end
    out_time <= next_time;
  end

  // OUTPUT CHECKER
  // Antenna a, sample m is shown when out_time = 4m + a + DUC_LAT.
  always @(posedge clk) begin
    if (running && out_beat.valid) begin
      longint rel;
      int     a;
      int     m;
      int     n;
      rel = out_time - longint'(DUC_LAT);
      a   = int'(rel & 3);
      m   = int'((rel - a) / 4);
      if (out_beat.ant != 2'(a)) begin
        errors++;
        $error("out_time %0d: antenna %0d, expected %0d", out_time, out_beat.ant, a);
      end
      n = floor_div(m, 4);
      begin
        for (int c = 0; c < N_CAR; c++) begin
          int  s;
          real ei;
          real eq;
          real di;
          real dq;
          bit  exp_gate;
          s  = 2 * a + c;
          ei = clip(z_at(s, m, 1'b0));
          eq = clip(z_at(s, m, 1'b1));
          di = real'($signed(out_beat.iq[c][15:0])) - ei;
          dq = real'($signed(out_beat.iq[c][31:16])) - eq;
          err_power += di * di + dq * dq;
          sig_power += ei * ei + eq * eq;
          if (di < 0) di = -di;
          if (dq < 0) dq = -dq;
          if (di > worst) worst = di;
          if (dq > worst) worst = dq;
          if (out_beat.iq[c] != 0) nonzero++;
          checked++;
          if (di > BOUND || dq > BOUND) begin
            errors++;
            if (errors < 20)
              $error(
                  "stream %0d m %0d: got %0d %0d, model %f %f",
                  s,
                  m,
                  $signed(
                      out_beat.iq[c][15:0]
                  ),
                  $signed(
                      out_beat.iq[c][31:16]
                  ),
                  ei,
                  eq
              );
          end
          exp_gate = (n >= 0 && n < N_IN) ? x_gate[s][n] : 1'b0;
          if (out_beat.gate[c] != exp_gate) begin
            errors++;
            if (errors < 20)
              $error("stream %0d m %0d: gate %0b, expected %0b", s, m, out_beat.gate[c], exp_gate);
          end
        end
        if (out_beat.sof != ((n >= 0 && n < N_IN) ? (x_sof[n] && (m % 4 == 0)) : 1'b0)) begin
          errors++;
          if (errors < 20) $error("m %0d antenna %0d: sof %0b", m, a, out_beat.sof);
        end
      end
    end
    // The event output holds its power-up value until the first reset edge
    if (reset_seen && evt.sat_duc) sat_seen++;
    if (!rst_n) reset_seen <= 1'b1;
  end

  // STIMULUS
  task automatic clear_inputs();
    for (int s = 0; s < N_STREAM; s++) begin
      for (int n = 0; n < N_IN; n++) begin
        x_i[s][n] = 0;
        x_q[s][n] = 0;
        x_gate[s][n] = 1'b0;
      end
    end
    for (int n = 0; n < N_IN; n++) x_sof[n] = (n == 0) || (n == N_IN / 2);
  endtask

  task automatic fill_random(int amplitude, int active_mask);
    for (int s = 0; s < N_STREAM; s++) begin
      if (active_mask[s]) begin
        for (int n = 0; n < N_IN - 48; n++) begin
          x_i[s][n] = $urandom_range(2 * amplitude) - amplitude;
          x_q[s][n] = $urandom_range(2 * amplitude) - amplitude;
          x_gate[s][n] = ($urandom_range(7) != 0);
        end
      end
    end
  endtask

  // Complex noise at an rms of -15 dBFS (sum of twelve uniforms per component)
  task automatic fill_noise();
    for (int s = 0; s < N_STREAM; s++) begin
      for (int n = 0; n < N_IN - 48; n++) begin
        real vi;
        real vq;
        vi = 0.0;
        vq = 0.0;
        for (int u = 0; u < 12; u++) begin
          vi += real'($urandom_range(1000000)) / 1000000.0 - 0.5;
          vq += real'($urandom_range(1000000)) / 1000000.0 - 0.5;
        end
        x_i[s][n] = $rtoi(vi * 4950.0 + ((vi < 0) ? -0.5 : 0.5));
        x_q[s][n] = $rtoi(vq * 4950.0 + ((vq < 0) ? -0.5 : 0.5));
        x_gate[s][n] = 1'b1;
      end
    end
  endtask

  // Each stream gets its own impulse position and sign; the outputs must show
  // the impulse response at exactly its contracted time and nothing else.
  task automatic fill_impulses();
    for (int s = 0; s < N_STREAM; s++) begin
      int n0;
      n0 = 20 + 31 * s;
      x_i[s][n0] = (s % 2 == 0) ? 16384 : -12000;
      x_q[s][n0+3] = 9000 + 100 * s;
      x_gate[s][n0] = 1'b1;
    end
  endtask

  // Largest alternating pattern, which overshoots through both filters.
  task automatic fill_overshoot(int stream);
    for (int n = 10; n < 200; n++) begin
      int sign;
      sign = ((n / 2) % 2 == 0) ? 1 : -1;
      x_i[stream][n] = (sign > 0) ? 32767 : -32768;
      x_q[stream][n] = (n % 3 == 0) ? 32767 : -32768;
      x_gate[stream][n] = 1'b1;
    end
  endtask

  function automatic int count_saturating_steps();
    int count;
    count = 0;
    for (int s = 0; s < N_STREAM; s++) begin
      for (int h = -8; h < 2 * int'(N_IN) + 8; h++) begin
        bit any;
        any = 1'b0;
        for (int k = 0; k < 2; k++) begin
          any |= clips(z_at(s, 2 * h + k, 1'b0)) || clips(z_at(s, 2 * h + k, 1'b1));
        end
        if (any) count++;
      end
    end
    return count;
  endfunction

  task automatic run_frame();
    load_time <= 1'b1;
    @(posedge clk);
    load_time <= 1'b0;
    lock <= 1'b1;
    @(posedge clk);
    lock <= 1'b0;
    running <= 1'b1;
    while (out_time < longint'(N_IN + TAIL) * 16 + longint'(DUC_LAT)) @(posedge clk);
    running <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "impulse";
    clear_inputs();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "impulse": begin
        fill_impulses();
        run_frame();
        // Exact centre sample of each impulse at its contracted time
      end
      "random": begin
        fill_random(6000, 8'hFF);
        run_frame();
      end
      "noise": begin
        real noise_dbc;
        fill_noise();
        run_frame();
        noise_dbc = 10.0 * $log10(err_power / sig_power);
        $display("tb_duc noise: signal %f dBFS rms, added noise %f dBc", 10.0 * $log10
                 (sig_power / checked / 32768.0 / 32768.0), noise_dbc);
        if (noise_dbc > -70.0) begin
          errors++;
          $error("DUC noise %f dBc above -70 dBc", noise_dbc);
        end
      end
      "independence": begin
        // Odd streams quiet: they must stay exactly zero next to busy neighbours
        fill_random(12000, 8'h55);
        run_frame();
      end
      "saturation": begin
        fill_random(3000, 8'hFD);
        fill_overshoot(1);
        sat_expected = count_saturating_steps();
        run_frame();
        if (sat_seen != sat_expected) begin
          errors++;
          $error("saturation events %0d, expected %0d", sat_seen, sat_expected);
        end
        if (sat_expected == 0) begin
          errors++;
          $error("saturation test produced no saturation");
        end
      end
      "relock": begin
        // Run with one stimulus, stop in mid-stream, lock again with another
        fill_random(8000, 8'hFF);
        load_time <= 1'b1;
        @(posedge clk);
        load_time <= 1'b0;
        lock <= 1'b1;
        @(posedge clk);
        lock <= 1'b0;
        running <= 1'b1;
        while (out_time < 16 * 150) @(posedge clk);
        running <= 1'b0;
        repeat (7) @(posedge clk);
        // The new input starts right after the lock, so stale state would show
        clear_inputs();
        fill_random(8000, 8'hA7);
        pre_now = 0;
        run_frame();
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    if (evt.sat_duc !== 1'b0 && test_name != "saturation") begin
      errors++;
    end
    if (test_name != "saturation" && sat_seen != 0) begin
      errors++;
      $error("unexpected saturation events: %0d", sat_seen);
    end
    if (checked < 1000 || nonzero < 100) begin
      errors++;
      $error("too little checked: %0d samples, %0d non-zero", checked, nonzero);
    end
    $display(
        "tb_duc %s: %0d samples checked, %0d non-zero, worst error %f LSB, saturation events %0d",
        test_name, checked, nonzero, worst, sat_seen);
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_duc: watchdog expired");
  end

endmodule
