class tba_frame_tests extends tba_limit_tests;

  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "frame_changes": frame_changes(cfg);
      default: env.error({"unknown frame test ", name});
    endcase
    env.summary(name);
  endtask

  // EVERY FRAME BANK CHANGE AT ONE COMMIT
  // Subframes 0, 1 (DwPTS) and 9 of frame 0 and subframe 0 of frame 1 are
  // sent, the rest is uplink. At the first frame boundary carrier 0 goes from
  // 6 to 100 RBs with its new IFFT shifts, from W = 0 to a 64-tap linear
  // ramp and to a new NCO. Carrier 1 carries one tone at bin 64 near full
  // scale (15 RBs, IFFT unshifted) and goes from a 32-tap raised cosine to a
  // 16-tap linear ramp and to a new NCO. Antennas 0 and 1 carry one carrier
  // at full gain, antennas 2 and 3 both at half gain. The delay of antenna 0
  // grows, antenna 1 keeps its own, so carrier 1's full-scale switch is seen
  // whole there, antenna 2 shrinks by a little and antenna 3 by a lot. The
  // CFR settings change too while both stages stay bypassed, and must have no
  // effect.
  //
  // Only the registers that change are written for the commit, so the rest
  // of the shadow bank must keep the first commit's values. The pulse of the
  // next frame comes one cycle late: one missing and one bad pulse.
  task frame_changes(tba_cfg cfg);
    localparam int TONE_RB = 12;  // bin 64 of 15 RBs is subcarrier 153
    localparam int TONE_RE = 9;
    longint    p;
    longint    boundary;
    tba_cfg    next;
    bit [31:0] cnt[13];
    bit [31:0] v;
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{6, 15};
    cfg.fft_shift = '{tba_cfg::shift_for(6), 11'h000};
    cfg.tdd = '{2'd0, 2'd1, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd0};
    cfg.dwpts_norm = 24144;
    cfg.nco = '{32'hF000_0000, 32'h1000_0000};
    cfg.gain = '{16'h8000, 16'h0000, 16'h0000, 16'h8000, 16'h4000, 16'h4000, 16'h4000, 16'h4000};
    cfg.ant_delay = '{0, 20, 8, 63};
    cfg.set_window(1, 32);
    cfg.cfr_thresh = '{16'd7000, 16'd6400};
    cfg.set_cfr_pulse(47, 0.14);
    next = cfg.copy();
    next.n_rb[0] = 100;
    next.fft_shift[0] = tba_pkg::FFT_SHIFT_DEFAULT;
    next.set_window_linear(0, 64);
    next.set_window_linear(1, 16);
    next.nco = '{32'hF400_0000, 32'h0C00_0000};
    next.ant_delay = '{8, 20, 0, 10};
    next.cfr_thresh = '{16'd6000, 16'd4400};
    next.set_cfr_pulse(21, 0.15);

    length = cycles(longint'(tba_pkg::FRAME_CYC) - cfg.advance + tba_pkg::FRAME_CYC + 16 * 30720 + 60000);
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 64);
    p = env.ctl.cycle + 400;
    $display("[test] programmed at %0d, lock pulse at %0d, run of %0d cycles", env.ctl.cycle, p, length);
    env.plan(cfg, p, p + length, next);
    env.pulse.start(p);
    env.pulse.add(p + tba_pkg::FRAME_CYC + 1);
    env.model.cnt[6] = 2;
    fork
      env.post_all(0, p + length + 100000);
      post_tones(1, p + length + 100000, TONE_RB * 12 + TONE_RE);
    join_none

    // changed registers alone, well before the next record-time boundary
    env.wait_until(env.model.frame_start(0) + 20000);
    write_changes(cfg, next);
    env.sw.commit();
    env.pulse.drop_next();
    boundary = env.model.frame_start(1) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD;
    env.wait_until(boundary + 100);
    env.bus.rd(tba_pkg::REG_STATUS, v);
    if (v[1]) env.error("commit still pending after the frame boundary");

    env.wait_until(p + length);
    env.finish(p, p + length);
    env.read_counters(cnt);
    counters_zero("full-scale tone", 8, 12, cnt);
  endtask

  // Writes the registers and table words of b that differ from a
  task write_changes(tba_cfg a, tba_cfg b);
    bit [31:0] w;
    int        n = 0;
    if (a.tdd_word() != b.tdd_word() || a.dwpts_norm != b.dwpts_norm || a.dwpts_ext != b.dwpts_ext ||
        a.cfr_bypass != b.cfr_bypass || a.meter_log2 != b.meter_log2 || a.clip_level != b.clip_level ||
        a.cp_mask != b.cp_mask || a.gain != b.gain || a.car_en != b.car_en)
      env.error("write_changes covers no change of TDD, DwPTS, CFR bypass, meter, clip, CP, gain or enable");
    if (a.cfr_thresh[0] != b.cfr_thresh[0]) begin
      env.bus.wr(tba_pkg::REG_CFR_THRESH0, {16'd0, b.cfr_thresh[0]});
      n++;
    end
    if (a.cfr_thresh[1] != b.cfr_thresh[1]) begin
      env.bus.wr(tba_pkg::REG_CFR_THRESH1, {16'd0, b.cfr_thresh[1]});
      n++;
    end
    if (a.cfr_pulse_len != b.cfr_pulse_len) begin
      env.bus.wr(tba_pkg::REG_CFR_PULSE_LEN, b.cfr_pulse_len);
      n++;
    end
    for (int i = 0; i < b.cfr_pulse_len; i++)
      if (a.pulse[i] != b.pulse[i]) begin
        env.bus.wr(tba_pkg::REG_PULSE_BASE + 12'(4 * i), b.pulse[i]);
        n++;
      end
    if (a.ant_delay != b.ant_delay) begin
      w = '0;
      for (int k = 0; k < 4; k++) w[8*k+:6] = 6'(b.ant_delay[k]);
      env.bus.wr(tba_pkg::REG_ANT_DELAY, w);
      n++;
    end
    for (int k = 0; k < 2; k++) begin
      bit [11:0] base = tba_pkg::REG_CAR_BASE + 12'(k) * tba_pkg::REG_CAR_STRIDE;
      if (a.n_rb[k] != b.n_rb[k]) begin
        env.bus.wr(base + tba_pkg::CAR_CTRL, {17'd0, 7'(b.n_rb[k]), 7'd0, b.car_en[k]});
        n++;
      end
      if (a.fft_shift[k] != b.fft_shift[k]) begin
        env.bus.wr(base + tba_pkg::CAR_FFT_SHIFT, {21'd0, b.fft_shift[k]});
        n++;
      end
      if (a.win_len[k] != b.win_len[k]) begin
        env.bus.wr(base + tba_pkg::CAR_WIN_LEN, b.win_len[k]);
        n++;
      end
      if (a.nco[k] != b.nco[k]) begin
        env.bus.wr(base + tba_pkg::CAR_NCO_FREQ, b.nco[k]);
        n++;
      end
      for (int i = 0; i < b.win_len[k]; i++)
        if (a.win[k][i] != b.win[k][i]) begin
          env.bus.wr(tba_pkg::REG_WIN_BASE + 12'h100 * 12'(k) + 12'(4 * i), {16'd0, b.win[k][i]});
          n++;
        end
    end
    $display("[test] %0d changed registers and table words written for the commit", n);
  endtask
endclass
