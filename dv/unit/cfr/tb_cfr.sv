`timescale 1ns / 1ps
// Unit testbench of tba_cfr: exact bypass, directed peaks and frame switches against a model, PAPR and EVM.
module tb_cfr;
  import tba_pkg::*;

  localparam int unsigned WATCHDOG = 3000000;
  localparam real PI = 3.141592653589793;
  localparam int unsigned N_FFT = 8192;  // 15 kHz bins at 122.88 Msps
  localparam int unsigned N_SC = 1200;  // subcarriers of a 20 MHz carrier
  localparam real FS = 122.88e6;
  localparam real CAR_MHZ[N_CAR] = '{-15.0, 22.5};
  localparam real PASS_MHZ = 18.0;
  localparam int unsigned FREE_AFTER = 32;  // generator busy span is len - h + FREE_AFTER samples
  localparam real PAPR_TARGET = 8.5;
  localparam real EVM_TARGET = 0.05;
  localparam int N_GEN_MODEL = 4;
  localparam int N_SET = 2;  // settings before and after a change
  localparam int RESTART_LEAD = 200;  // samples from the restarted commit to the change

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      lock = 1'b0;
  cfg_t      cfg;
  tbl_wr_t   tbl_wr;
  ant_beat_t beat;
  ant_beat_t out_beat;
  evt_t      evt;

  always #1 clk = ~clk;

  tba_cfr u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_lock (lock),
      .i_cfg   (cfg),
      .i_tbl_wr(tbl_wr),
      .i_beat  (beat),
      .o_beat  (out_beat),
      .o_evt   (evt)
  );

  string test_name;
  int errors = 0;
  int cycles = 0;
  int n_samples;  // per antenna
  int pulse_len;
  int thresh;
  int skip_seen = 0;
  int sat_seen = 0;

  // Stimulus and capture, per antenna and sample
  int x_i[N_ANT][$];
  int x_q[N_ANT][$];
  bit x_gate[N_ANT][$];
  bit x_sof[N_ANT][$];
  int y_i[N_ANT][$];
  int y_q[N_ANT][$];
  bit y_gate[N_ANT][$];
  bit y_sof[N_ANT][$];
  real pulse_re[PULSE_TAPS];
  real pulse_im[PULSE_TAPS];

  // Settings in force before (0) and after (1) a change, as the model sees them
  real set_re[N_SET][PULSE_TAPS];
  real set_im[N_SET][PULSE_TAPS];
  logic [31:0] set_word[N_SET][PULSE_TAPS];
  int set_len[N_SET];
  int set_thresh[N_SET];
  int mark_off[N_ANT] = '{0, 0, 0, 0};  // marker offset per antenna, in samples

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "tb_cfr: watchdog after %0d cycles", cycles);
    if (rst_n && evt.cfr_skip) skip_seen++;
    if (rst_n && evt.sat_cfr) sat_seen++;
  end

  // CAPTURE AND LATENCY
  bit in_valid_hist[$];
  int in_ant_hist  [$];

  always @(posedge clk) begin
    bit v;
    int a;
    in_valid_hist.push_back(rst_n && beat.valid && !lock);
    in_ant_hist.push_back(beat.ant);
    if (in_valid_hist.size() > CFR_LAT) begin
      v = in_valid_hist.pop_front();
      a = in_ant_hist.pop_front();
      if (rst_n && out_beat.valid !== v) begin
        errors++;
        $error("tb_cfr: output valid %b, expected %b (latency %0d)", out_beat.valid, v, CFR_LAT);
      end else if (v) begin
        if (out_beat.ant != 2'(a)) begin
          errors++;
          $error("tb_cfr: output antenna %0d, expected %0d", out_beat.ant, a);
        end
        y_i[a].push_back(int'(out_beat.iq.i));
        y_q[a].push_back(int'(out_beat.iq.q));
        y_gate[a].push_back(out_beat.gate);
        y_sof[a].push_back(out_beat.sof);
      end
    end
  end

  // FFT OVER MODULE ARRAYS
  real fft_re[N_FFT];
  real fft_im[N_FFT];

  task automatic fft(bit inverse);
    int  j;
    real wr;
    real wi;
    real tr;
    real ti;
    real ang;
    j = 0;
    for (int i = 1; i < N_FFT; i++) begin
      int bit_mask;
      bit_mask = N_FFT >> 1;
      while (j & bit_mask) begin
        j ^= bit_mask;
        bit_mask >>= 1;
      end
      j |= bit_mask;
      if (i < j) begin
        tr = fft_re[i];
        fft_re[i] = fft_re[j];
        fft_re[j] = tr;
        ti = fft_im[i];
        fft_im[i] = fft_im[j];
        fft_im[j] = ti;
      end
    end
    for (int len = 2; len <= N_FFT; len <<= 1) begin
      ang = 2.0 * PI / real'(len) * (inverse ? 1.0 : -1.0);
      for (int i = 0; i < N_FFT; i += len) begin
        for (int k = 0; k < len / 2; k++) begin
          real ur;
          real ui;
          real vr;
          real vi;
          wr = $cos(ang * k);
          wi = $sin(ang * k);
          ur = fft_re[i+k];
          ui = fft_im[i+k];
          vr = fft_re[i+k+len/2] * wr - fft_im[i+k+len/2] * wi;
          vi = fft_re[i+k+len/2] * wi + fft_im[i+k+len/2] * wr;
          fft_re[i+k] = ur + vr;
          fft_im[i+k] = ui + vi;
          fft_re[i+k+len/2] = ur - vr;
          fft_im[i+k+len/2] = ui - vi;
        end
      end
    end
  endtask

  function automatic int carrier_bin(int c, int sc);
    int centre;
    int offset;
    centre = int'(CAR_MHZ[c] * 1.0e6 / 15.0e3);
    offset = (sc < N_SC / 2) ? sc - N_SC / 2 : sc - N_SC / 2 + 1;  // skip the carrier's DC
    return (centre + offset + N_FFT) % N_FFT;
  endfunction

  // PULSE: windowed sinc per carrier band, summed, one at the centre tap
  task automatic make_pulse(int len);
    int  h;
    real t;
    real s;
    real w;
    h = (len - 1) / 2;
    for (int k = 0; k < PULSE_TAPS; k++) begin
      pulse_re[k] = 0.0;
      pulse_im[k] = 0.0;
      if (k >= len) continue;
      t = real'(k - h);
      s = (t == 0.0) ? 1.0 :
          $sin(PI * PASS_MHZ * 1.0e6 / FS * t) / (PI * PASS_MHZ * 1.0e6 / FS * t);
      w = (len == 1) ? 1.0 : 0.5 - 0.5 * $cos(2.0 * PI * real'(k + 1) / real'(len + 1));
      for (int c = 0; c < N_CAR; c++) begin
        pulse_re[k] += 0.5 * w * s * $cos(2.0 * PI * CAR_MHZ[c] * 1.0e6 / FS * t);
        pulse_im[k] += 0.5 * w * s * $sin(2.0 * PI * CAR_MHZ[c] * 1.0e6 / FS * t);
      end
    end
  endtask

  // Quantizes the pulse arrays into one set of settings
  task automatic keep_pulse(int set, int len, bit wild, bit turn);
    if (wild) begin
      // large side taps push neighbours of a peak past full scale
      for (int k = 0; k < PULSE_TAPS; k++) begin
        pulse_re[k] = real'(int'($urandom_range(60000)) - 30000) / 16384.0;
        pulse_im[k] = real'(int'($urandom_range(60000)) - 30000) / 16384.0;
      end
    end
    for (int k = 0; k < PULSE_TAPS; k++) begin
      cplx16_t p;
      real     re;
      real     im;
      // a quarter turn makes every tap of the second table differ from the first
      re = turn ? -pulse_im[k] : pulse_re[k];
      im = turn ? pulse_re[k] : pulse_im[k];
      p.i = 16'($rtoi(re * 16384.0 + (re >= 0 ? 0.5 : -0.5)));
      p.q = 16'($rtoi(im * 16384.0 + (im >= 0 ? 0.5 : -0.5)));
      set_word[set][k] = p;
      set_re[set][k] = real'(p.i) / 16384.0;
      set_im[set][k] = real'(p.q) / 16384.0;
    end
    set_len[set] = len;
  endtask

  // TABLE LOAD
  // The register file sends both window tables and then the pulse table,
  // one tap per cycle; the unit must take only the pulse words.
  task automatic send_tables(int set);
    for (int id = 0; id < 3; id++) begin
      for (int k = 0; k < PULSE_TAPS; k++) begin
        @(negedge clk);
        tbl_wr.valid = 1'b1;
        tbl_wr.id    = tbl_id_e'(id);
        tbl_wr.tap   = TAP_W'(k);
        tbl_wr.last  = k == PULSE_TAPS - 1;
        tbl_wr.data  = (id == int'(TBL_PULSE)) ? set_word[set][k] : $urandom();
      end
    end
    @(negedge clk);
    tbl_wr = '0;
  endtask

  // Frame bank commit followed by the table load
  task automatic commit(int set);
    cfg.cfr_thresh    = {16'(set_thresh[set]), 16'(set_thresh[set])};
    cfg.cfr_pulse_len = 7'(set_len[set]);
    repeat (3) @(negedge clk);
    send_tables(set);
  endtask

  // A load whose pulse table is cut after restart_cut taps by a second
  // commit, so the register file sends the whole load again from the first
  // window tap. The cut taps are random and their length is never taken.
  int restart_cut;
  int restart_mark;  // sample of the marker that meets the restarted load
  int restart_cycle;  // input cycle of the restart's first word
  int restart_last_cycle;  // input cycle of the restart's last pulse tap
  int restart_mark_cycle;  // input cycle of the marker on antenna 0

  task automatic commit_restart(int set);
    cfg.cfr_pulse_len = (set_len[set] == PULSE_TAPS) ? 7'd1 : 7'(PULSE_TAPS);
    repeat (3) @(negedge clk);
    for (int n = 0; n < 2 * PULSE_TAPS + restart_cut; n++) begin
      @(negedge clk);
      tbl_wr.valid = 1'b1;
      tbl_wr.id    = tbl_id_e'(n / PULSE_TAPS);
      tbl_wr.tap   = TAP_W'(n % PULSE_TAPS);
      tbl_wr.last  = (n % PULSE_TAPS) == PULSE_TAPS - 1;
      tbl_wr.data  = $urandom();
    end
    cfg.cfr_pulse_len = 7'(set_len[set]);
    restart_cycle = cycles + 2;
    send_tables(set);
    restart_last_cycle = restart_cycle + 3 * PULSE_TAPS - 1;
  endtask

  // STIMULUS
  // A change is "thresh", "bypass" or "switch" (threshold, length and pulse)
  // at every antenna's second marker, or "reload": new settings loaded while
  // the stream is stopped for a relock. "restart" changes length and pulse
  // through a restarted load, with one more marker while it runs that must
  // keep the old pulse. The threshold stays the same, because that marker
  // would take the new threshold with the old pulse and the model ties the
  // two to one set.
  int    relock_at = -1;
  string change;
  int    change_at = 1500;
  int    thresh2;

  function automatic int set_at(int a, int n);
    if ((change == "thresh" || change == "switch" || change == "restart")
        && n >= change_at + mark_off[a])
      return 1;
    if (change == "reload" && relock_at > 0 && n >= relock_at) return 1;
    return 0;
  endfunction

  function automatic bit active_at(int a, int n);
    return !(change == "bypass" && n >= change_at + mark_off[a]);
  endfunction

  task automatic drive();
    for (int n = 0; n < n_samples; n++) begin
      if (n == change_at - 100 && (change == "thresh" || change == "switch")) begin
        fork
          commit(1);
        join_none
      end
      if (n == change_at - 100 && change == "bypass") cfg.cfr_bypass = 2'b11;
      if (n == change_at - RESTART_LEAD && change == "restart") begin
        fork
          commit_restart(1);
        join_none
      end
      if (n == relock_at) begin
        @(negedge clk);
        beat = '0;
        repeat (CFR_LAT + 8) @(negedge clk);
        if (change == "reload") commit(1);
        lock = 1'b1;
        @(negedge clk);
        lock = 1'b0;
        repeat ($urandom_range(1, 7)) @(negedge clk);
      end
      for (int a = 0; a < N_ANT; a++) begin
        @(negedge clk);
        beat.valid = 1'b1;
        beat.ant   = 2'(a);
        beat.gate  = x_gate[a][n];
        beat.sof   = x_sof[a][n];
        beat.iq.i  = 16'(x_i[a][n]);
        beat.iq.q  = 16'(x_q[a][n]);
        if (a == 0 && n == restart_mark) restart_mark_cycle = cycles + 1;
      end
    end
    @(negedge clk);
    beat = '0;
    repeat (CFR_LAT + 20) @(negedge clk);
  endtask

  // OFDM-LIKE INPUT
  real sym_re[N_ANT][$];  // clean transmitted spectrum, per antenna, all symbols back to back
  real sym_im[N_ANT][$];

  task automatic make_ofdm(int n_sym, real rms);
    real scale;
    scale = rms / $sqrt(real'(2 * N_SC));
    for (int a = 0; a < N_ANT; a++) begin
      for (int s = 0; s < n_sym; s++) begin
        for (int k = 0; k < N_FFT; k++) begin
          fft_re[k] = 0.0;
          fft_im[k] = 0.0;
        end
        for (int c = 0; c < N_CAR; c++) begin
          for (int sc = 0; sc < N_SC; sc++) begin
            int b;
            b = carrier_bin(c, sc);
            fft_re[b] = ($urandom_range(1) == 1) ? 0.7071067811865476 : -0.7071067811865476;
            fft_im[b] = ($urandom_range(1) == 1) ? 0.7071067811865476 : -0.7071067811865476;
          end
        end
        fft(1'b1);
        for (int k = 0; k < N_FFT; k++) begin
          int vi;
          int vq;
          vi = $rtoi(fft_re[k] * scale + (fft_re[k] >= 0 ? 0.5 : -0.5));
          vq = $rtoi(fft_im[k] * scale + (fft_im[k] >= 0 ? 0.5 : -0.5));
          x_i[a].push_back(vi);
          x_q[a].push_back(vq);
          x_gate[a].push_back(1'b1);
          x_sof[a].push_back(s == 0 && k == 0);
        end
      end
    end
    n_samples = n_sym * N_FFT;
  endtask

  function automatic real papr_db(int a_first, int a_last, bit use_out, real prob);
    real p[$];
    real mean;
    int idx;
    mean = 0.0;
    for (int a = a_first; a <= a_last; a++) begin
      for (int n = 0; n < n_samples; n++) begin
        real v;
        v = use_out ? real'(y_i[a][n]) ** 2 + real'(y_q[a][n]) ** 2
                    : real'(x_i[a][n]) ** 2 + real'(x_q[a][n]) ** 2;
        p.push_back(v);
        mean += v;
      end
    end
    mean /= real'(p.size());
    p.rsort();
    idx = int'(prob * real'(p.size()));
    return 10.0 * $log10(p[idx] / mean);
  endfunction

  task automatic measure_ofdm(int n_sym);
    real evm_num  [N_CAR];
    real evm_den  [N_CAR];
    real papr_in;
    real papr_out;
    real evm;
    for (int c = 0; c < N_CAR; c++) begin
      evm_num[c] = 0.0;
      evm_den[c] = 0.0;
    end
    for (int a = 0; a < N_ANT; a++) begin
      if (y_i[a].size() != n_samples) begin
        errors++;
        $error("tb_cfr: antenna %0d captured %0d samples of %0d", a, y_i[a].size(), n_samples);
        return;
      end
      for (int s = 0; s < n_sym; s++) begin
        real ref_re[N_FFT];
        real ref_im[N_FFT];
        for (int k = 0; k < N_FFT; k++) begin
          fft_re[k] = real'(x_i[a][s*N_FFT+k]);
          fft_im[k] = real'(x_q[a][s*N_FFT+k]);
        end
        fft(1'b0);
        ref_re = fft_re;
        ref_im = fft_im;
        for (int k = 0; k < N_FFT; k++) begin
          fft_re[k] = real'(y_i[a][s*N_FFT+k]);
          fft_im[k] = real'(y_q[a][s*N_FFT+k]);
        end
        fft(1'b0);
        for (int c = 0; c < N_CAR; c++) begin
          for (int sc = 0; sc < N_SC; sc++) begin
            int b;
            b = carrier_bin(c, sc);
            evm_num[c] += (fft_re[b] - ref_re[b]) ** 2 + (fft_im[b] - ref_im[b]) ** 2;
            evm_den[c] += ref_re[b] ** 2 + ref_im[b] ** 2;
          end
        end
      end
    end
    papr_in  = papr_db(0, N_ANT - 1, 1'b0, 1.0e-4);
    papr_out = papr_db(0, N_ANT - 1, 1'b1, 1.0e-4);
    $display("tb_cfr: %0d samples per antenna, threshold %0d (8 dB over rms), pulse %0d taps",
             n_samples, thresh, pulse_len);
    $display("tb_cfr: PAPR at 1e-4: input %.2f dB, output %.2f dB (target <= %.1f dB)", papr_in,
             papr_out, PAPR_TARGET);
    if (papr_out > PAPR_TARGET) begin
      errors++;
      $error("tb_cfr: PAPR target missed");
    end
    for (int c = 0; c < N_CAR; c++) begin
      evm = $sqrt(evm_num[c] / evm_den[c]);
      $display("tb_cfr: carrier %0d added EVM %.2f %% (target <= %.1f %%)", c, 100.0 * evm,
               100.0 * EVM_TARGET);
      if (evm > EVM_TARGET) begin
        errors++;
        $error("tb_cfr: EVM target missed on carrier %0d", c);
      end
    end
    $display("tb_cfr: cfr_skip events %0d, sat_cfr events %0d", skip_seen, sat_seen);
  endtask

  // DIRECTED PEAKS MODEL
  // One stage active; peaks, generator choice and skips follow the rules
  // written in the interface notes.
  int sat_sure = 0;
  int sat_maybe = 0;

  task automatic check_directed(int stage);
    int  busy_until[N_GEN_MODEL];
    int  skips;
    int  taken;
    int  taken_new;
    real worst;
    skips = 0;
    taken_new = 0;
    taken = 0;
    worst = 0.0;
    for (int a = 0; a < N_ANT; a++) begin
      real corr_re[$];
      real corr_im[$];
      real corr_abs[$];
      longint p[$];
      for (int n = 0; n < n_samples; n++) begin
        corr_re.push_back(0.0);
        corr_im.push_back(0.0);
        corr_abs.push_back(0.0);
        p.push_back(longint'(x_i[a][n]) ** 2 + longint'(x_q[a][n]) ** 2);
      end
      for (int g = 0; g < N_GEN_MODEL; g++) busy_until[g] = -1000000;
      for (int n = 0; n + 1 < n_samples; n++) begin
        bit     peak;
        int     g_pick;
        real    mag;
        real    ex;
        longint p_prev;
        int     level;
        int     set;
        int     len;
        int     h;
        // a relock clears the history and every generator
        if (n == relock_at) begin
          for (int g = 0; g < N_GEN_MODEL; g++) busy_until[g] = -1000000;
        end
        if (n + 1 == relock_at) continue;
        p_prev = (n == 0 || n == relock_at) ? 0 : p[n-1];
        // the whole pulse of a peak follows the settings in force at the peak
        set = set_at(a, n);
        level = set_thresh[set];
        len = set_len[set];
        h = (len - 1) / 2;
        peak   = p[n] > longint'(level) * longint'(level) && p[n] >= p_prev && p[n] > p[n+1]
                 && active_at(a, n);
        if (!peak) continue;
        g_pick = -1;
        for (int g = N_GEN_MODEL - 1; g >= 0; g--) if (n >= busy_until[g]) g_pick = g;
        if (g_pick < 0) begin
          skips++;
          continue;
        end
        taken++;
        if (set == 1) taken_new++;
        busy_until[g_pick] = n + len - h + FREE_AFTER;
        mag = $sqrt(real'(p[n]));
        ex = mag - real'(level);
        for (int k = 0; k < len; k++) begin
          int  m;
          real cr;
          real ci;
          m = n - h + k;
          if (m < 0 || m >= n_samples) continue;
          if (relock_at > 0 && (n < relock_at) != (m < relock_at)) continue;
          if (!active_at(a, m)) continue;
          cr = ex * real'(x_i[a][n]) / mag;
          ci = ex * real'(x_q[a][n]) / mag;
          corr_re[m] += cr * set_re[set][k] - ci * set_im[set][k];
          corr_im[m] += cr * set_im[set][k] + ci * set_re[set][k];
          corr_abs[m] += (ex * 2.0e-3 + 1.5) * $sqrt(set_re[set][k] ** 2 + set_im[set][k] ** 2);
        end
      end
      for (int n = 0; n < n_samples; n++) begin
        real er;
        real ei;
        real bound;
        real want_i;
        real want_q;
        want_i = real'(x_i[a][n]) - corr_re[n];
        want_q = real'(x_q[a][n]) - corr_im[n];
        // output rounding, plus the CORDIC's relative and fixed-point error on every pulse present
        bound  = 1.0 + corr_abs[n];
        if (want_i > 32767.0 + bound || want_i < -32768.0 - bound
            || want_q > 32767.0 + bound || want_q < -32768.0 - bound)
          sat_sure++;
        else if (want_i > 32767.0 - bound || want_i < -32768.0 + bound
                 || want_q > 32767.0 - bound || want_q < -32768.0 + bound)
          sat_maybe++;
        if (want_i > 32767.0) want_i = 32767.0;
        if (want_i < -32768.0) want_i = -32768.0;
        if (want_q > 32767.0) want_q = 32767.0;
        if (want_q < -32768.0) want_q = -32768.0;
        er = real'(y_i[a][n]) - want_i;
        ei = real'(y_q[a][n]) - want_q;
        if (er < 0) er = -er;
        if (ei < 0) ei = -ei;
        if (er > worst) worst = er;
        if (ei > worst) worst = ei;
        if ((er > bound || ei > bound) && errors < 20) begin
          errors++;
          $error("tb_cfr: stage %0d antenna %0d sample %0d got (%0d,%0d), model (%.1f,%.1f)",
                 stage, a, n, y_i[a][n], y_q[a][n], real'(x_i[a][n]) - corr_re[n],
                 real'(x_q[a][n]) - corr_im[n]);
        end
        if (y_gate[a][n] !== x_gate[a][n] || y_sof[a][n] !== x_sof[a][n]) begin
          errors++;
          $error("tb_cfr: gate or marker moved at antenna %0d sample %0d", a, n);
        end
      end
    end
    $display(
        "tb_cfr: directed stage %0d pulse %0d: %0d peaks taken, %0d skipped (model), %0d skip events, worst error %.2f LSB",
        stage, pulse_len, taken, skips, skip_seen, worst);
    if (set_len[1] != set_len[0] || set_thresh[1] != set_thresh[0]) begin
      $display("tb_cfr: %0d peaks taken with the new settings (threshold %0d, pulse %0d taps)",
               taken_new, set_thresh[1], set_len[1]);
      if (taken_new == 0) begin
        errors++;
        $error("tb_cfr: no peak under the new settings");
      end
    end
    if (skips != skip_seen) begin
      errors++;
      $error("tb_cfr: skip count %0d, model %0d", skip_seen, skips);
    end
    $display("tb_cfr: sat_cfr events %0d, model %0d certain and %0d borderline", sat_seen,
             sat_sure, sat_maybe);
    if (sat_seen < sat_sure || sat_seen > sat_sure + sat_maybe) begin
      errors++;
      $error("tb_cfr: saturation count outside the model's range");
    end
    if (taken == 0 || skips == 0) begin
      errors++;
      $error("tb_cfr: directed pattern exercised too little");
    end
  endtask

  // The middle marker met the restarted load at the stage under test
  task automatic check_restart(int stage);
    int mark;
    mark = restart_mark_cycle + stage * CFR_STAGE_LAT;
    $display("tb_cfr: pulse load cut after %0d taps, restart in cycle %0d, last tap in %0d, marker at stage %0d in %0d",
             restart_cut, restart_cycle, restart_last_cycle, stage, mark);
    if (mark <= restart_cycle || mark >= restart_last_cycle) begin
      errors++;
      $error("tb_cfr: the middle marker missed the restarted load");
    end
  endtask

  task automatic make_spikes();
    int n;
    n_samples = 3000;
    for (int a = 0; a < N_ANT; a++) begin
      for (int k = 0; k < n_samples; k++) begin
        // a quiet floor below the threshold keeps the local maximum rule busy
        x_i[a].push_back(int'($urandom_range(400)) - 200);
        x_q[a].push_back(int'($urandom_range(400)) - 200);
        x_gate[a].push_back(1'b1);
        x_sof[a].push_back(k == 40 + mark_off[a] || (change != "" && k == change_at + mark_off[a])
                           || k == restart_mark);
      end
      // peaks close to the start of the stream and of a restart
      x_i[a][5] = thresh + 3000;
      if (relock_at > 0) x_q[a][relock_at+3] = -thresh - 2500;
      n = 80;
      while (n < n_samples - 100) begin
        real ang;
        real amp;
        int  kind;
        ang = 2.0 * PI * real'($urandom_range(9999)) / 10000.0;
        amp = real'(thresh) + 200.0 + real'($urandom_range(9000));
        x_i[a][n] = $rtoi(amp * $cos(ang));
        x_q[a][n] = $rtoi(amp * $sin(ang));
        kind = $urandom_range(9);
        if (kind == 0) begin
          // plateau: the later of two equal samples is the peak
          x_i[a][n+1] = x_i[a][n];
          x_q[a][n+1] = x_q[a][n];
        end else if (kind == 1) begin
          // just below the threshold
          x_i[a][n] = thresh - 1;
          x_q[a][n] = 0;
        end
        case ($urandom_range(
            5
        ))
          0: n += pulse_len - (pulse_len - 1) / 2 + FREE_AFTER;  // exactly when a generator frees
          1: n += pulse_len - (pulse_len - 1) / 2 + FREE_AFTER - 1;
          2: n += 2 + $urandom_range(6);
          3: n += 3;
          default: n += 2 + $urandom_range(40);
        endcase
      end
      if (change == "switch") place_around(a, change_at + mark_off[a]);
      if (change == "reload") place_around(a, relock_at + 4);
      if (change == "restart") begin
        place_around(a, restart_mark);
        place_around(a, change_at);
      end
    end
  endtask

  // Peaks on either side of a switch: one between the two thresholds and
  // one far above them on each side, on a clear floor
  task automatic place_around(int a, int m);
    for (int k = m - 8; k <= m + 8; k++) begin
      x_i[a][k] = int'($urandom_range(400)) - 200;
      x_q[a][k] = int'($urandom_range(400)) - 200;
    end
    x_i[a][m-4] = thresh + 1200;
    x_q[a][m-1] = -(thresh2 + 3000);
    x_i[a][m+1] = thresh2 + 2000;
    x_q[a][m+5] = thresh + 1200;
  endtask

  initial begin
    int  n_sym;
    real rms;
    int  stage;
    int  len2;
    bit  new_table;
    if (!$value$plusargs("test=%s", test_name)) test_name = "papr";
    if (!$value$plusargs("len=%d", pulse_len)) pulse_len = 63;
    if (!$value$plusargs("symbols=%d", n_sym)) n_sym = 4;
    if (!$value$plusargs("stage=%d", stage)) stage = 0;
    if (!$value$plusargs("relock_at=%d", relock_at)) relock_at = -1;
    if (!$value$plusargs("change=%s", change)) change = "";
    if (!$value$plusargs("len2=%d", len2)) len2 = 21;
    if (change == "reload") change_at = relock_at + 200;
    // marker offsets as antenna delays of 0 to 63 samples give them
    if ($test$plusargs("offsets")) mark_off = '{0, 63, 21, 42};
    cfg = '0;
    tbl_wr = '0;
    beat = '0;
    rms = 4000.0;
    thresh = $rtoi(rms * $pow(10.0, 8.0 / 20.0) + 0.5);
    thresh2 = thresh + 2500;
    new_table = change == "switch" || change == "reload" || change == "restart";
    // middle marker halfway through the restarted load, as stage 0 or 1 sees it
    if (!$value$plusargs("cut=%d", restart_cut)) restart_cut = 40;
    restart_mark = -1;
    if (change == "restart")
      restart_mark = change_at - RESTART_LEAD
          + (2 * PULSE_TAPS + restart_cut + 3 * PULSE_TAPS / 2 - stage * CFR_STAGE_LAT) / 4;
    make_pulse(pulse_len);
    keep_pulse(0, pulse_len, $test$plusargs("wild_pulse"), 1'b0);
    set_thresh[0] = thresh;
    set_thresh[1] = (change == "thresh" || (new_table && change != "restart")) ? thresh2 : thresh;
    if (new_table) begin
      make_pulse(len2);
      keep_pulse(1, len2, 1'b0, 1'b1);
    end else begin
      set_re[1]   = set_re[0];
      set_im[1]   = set_im[0];
      set_word[1] = set_word[0];
      set_len[1]  = set_len[0];
    end
    cfg.cfr_bypass = 2'b00;
    if (test_name == "bypass") cfg.cfr_bypass = 2'b11;
    if (test_name == "directed") cfg.cfr_bypass = (stage == 0) ? 2'b10 : 2'b01;
    if (test_name == "directed") make_spikes();
    else make_ofdm(n_sym, rms);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // the first load comes while the unit is not locked
    commit(0);
    repeat (3) @(negedge clk);
    lock = 1'b1;
    @(negedge clk);
    lock = 1'b0;
    repeat (3) @(negedge clk);
    drive();

    if (test_name == "bypass") begin
      int diff;
      diff = 0;
      for (int a = 0; a < N_ANT; a++) begin
        for (int n = 0; n < n_samples; n++) begin
          if (y_i[a][n] != x_i[a][n] || y_q[a][n] != x_q[a][n] || y_gate[a][n] != x_gate[a][n]
              || y_sof[a][n] != x_sof[a][n])
            diff++;
        end
      end
      $display("tb_cfr: bypass: %0d of %0d samples differ", diff, N_ANT * n_samples);
      for (int n = 0; n < 4; n++)
      $display("  in %0d %0d out %0d %0d", x_i[0][n], x_q[0][n], y_i[0][n], y_q[0][n]);
      if (diff != 0 || skip_seen != 0 || sat_seen != 0) begin
        errors++;
        $error("tb_cfr: bypass changed the stream");
      end
    end else if (test_name == "directed") begin
      check_directed(stage);
      if (change == "restart") check_restart(stage);
    end else begin
      measure_ofdm(n_sym);
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
