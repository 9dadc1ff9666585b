class tba_limit_tests extends tba_test_base;
  localparam int unsigned FLUSH_DRAIN = 1024;  // timer ignores the flush busy for this long
  localparam int unsigned PROBE_AT = 600;      // pulse inside the drain, after the relock
  localparam int unsigned LATE_FIRST = 150000; // main variant, ADVANCE below ADVANCE_MAX

  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "relock_quick": relock_quick(cfg);
      "win_table_full": win_table_full(cfg);
      default: env.error({"unknown limit test ", name});
    endcase
    env.summary(name);
  endtask

  function void counters_zero(string when, int first, int last, bit [31:0] v[13]);
    for (int i = first; i <= last; i++)
      if (v[i] != 0) env.error($sformatf("%s: event counter %0d is %0d", when, i, v[i]));
  endfunction

  // QUICK RELOCK
  // Both carriers send three symbols with CFR peaks frequent, a relock comes
  // in the middle of the third, a pulse inside the drain must be ignored, and
  // the new lock comes as soon as STATUS shows the flush over, then FDD with
  // new tables. +bypass turns CFR off for the sample-exact check, and
  // +advance_max locks with ADVANCE at ADVANCE_MAX, so the first commit loads
  // the new window and pulse tables 16 cycles after the lock.
  task relock_quick(tba_cfg cfg);
    bit        bypass = $test$plusargs("bypass");
    bit        at_max = $test$plusargs("advance_max");
    real       above = 6.0;  // thresholds in dB above the RMS
    tba_cfg    cfg2;
    tba_sym    s;
    longint    p1;
    longint    p;
    longint    r;
    longint    flush_end = -1;
    longint    drain_end;
    longint    first_gate;
    bit [1:0]  resp;
    bit [31:0] v;
    bit [31:0] cnt[13];
    bit        lock_seen = 0;
    bit        probe_seen = 0;
    int        earlier[13];
    int        i;
    int        n_zero;

    // first lock, CFR on unless bypassed. Short reads let the units drain
    // quickly, so the flush busy falls long before the drain ends.
    env.ddr.lat_min = 20;
    env.ddr.lat_max = 200;
    cfg.car_en = '{1, 1};
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    cfg.set_window(0, 16);
    cfg.set_window(1, 16);
    cfg.ant_delay = '{0, 63, 17, 40};
    // three whole symbols in a special subframe 0, the rest uplink
    cfg.tdd = '{2'd1, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2};
    cfg.dwpts_norm = 6592;
    if (!bypass) begin
      cfg.cfr_bypass = 2'b00;
      cfg.cfr_thresh[0] = thresh_db(cfg, above);
      cfg.cfr_thresh[1] = cfg.cfr_thresh[0];
      cfg.set_cfr_pulse(63, 0.16);
    end
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 16);
    p1 = env.ctl.cycle + 400;
    env.plan(cfg, p1, p1 + 400000);
    post_rings(p1 + 500000);
    env.pulse.start(p1);
    $display("[test] first lock at %0d, CFR %s, thresholds %0d", p1, bypass ? "bypassed" : "on",
             cfg.cfr_thresh[0]);

    // second bank in the shadow while the first plays, new tables included
    cfg2 = cfg.copy();
    cfg2.sfn_init = $urandom_range(1023);
    cfg2.tdd = '{default: 2'd0};
    cfg2.advance = at_max ? tba_pkg::ADVANCE_MAX : tba_pkg::ADVANCE_MAX - LATE_FIRST;
    cfg2.cp_mask[0] = 10'b00_0000_0001;
    cfg2.set_window_linear(0, 48);
    cfg2.set_window(1, 64);
    cfg2.nco[0] = 32'hEC00_0000;
    if (!bypass) begin
      cfg2.cfr_thresh[0] = thresh_db(cfg2, above + 0.5);
      cfg2.cfr_thresh[1] = thresh_db(cfg2, above);
      cfg2.set_cfr_pulse(31, 0.10);
    end
    env.wait_until(p1 + 200);
    env.bus.rd(tba_pkg::REG_STATUS, v);
    if (v[1]) env.error("first commit still pending after the lock");
    env.sw.write_config(cfg2);

    // Relock in the middle of the last symbol of the first subframe as the CP
    // unit sends it. Its IFFT jobs are long done, so the units drain in a few
    // hundred cycles and only the timer holds the flush for the whole drain.
    s = env.model.syms[0][2];
    env.wait_until(s.start - tba_pkg::L_OUT + 16 * (s.gate_len / 2) - 40);
    env.sw.stop = 1;
    while (env.bus.busy) @(negedge env.ctl.clk);
    env.bus.stall_pct = 0;
    env.bus.write(tba_pkg::REG_CTRL, 32'h2, resp, r);
    env.pulse.add(r + PROBE_AT);
    $display("[test] relock in cycle %0d, %0d cycles into symbol %0d of carrier 0 (output time), %0d reads in flight",
             r, r - (s.start - tba_pkg::L_OUT), s.sym, env.ddr.reads_open);
    env.sw.commit();

    // first lock up to the relock
    env.model.horizon = r;
    for (int c = 0; c < 2; c++) env.model.match(env.sw.descs[c], c);
    earlier = env.model.cnt;
    foreach (earlier[k])
      if (k <= 6 && earlier[k] != 0) env.error($sformatf("model expects event %0d before the relock", k));
    env.sb.check(p1, r + tba_pkg::L_OUT);

    // flush: busy for the whole drain, the probe pulse ignored, then the new lock
    do begin
      longint at;
      env.bus.rd(tba_pkg::REG_STATUS, v);
      at = env.bus.last_ar + 1;
      if (at > r + PROBE_AT + 4) probe_seen = 1;
      if (v[0] && !lock_seen) begin
        lock_seen = 1;
        env.error($sformatf("STATUS reads locked in cycle %0d, %0d cycles after the relock", at, at - r));
      end
      if (!v[2] && flush_end < 0) begin
        flush_end = at;
        if (at <= r + FLUSH_DRAIN)
          env.error($sformatf("flush over in cycle %0d, %0d cycles after the relock (at least %0d)", at,
                              at - r, FLUSH_DRAIN + 1));
      end
    end while ((flush_end < 0 || !probe_seen) && env.ctl.cycle < r + 20000);
    if (flush_end < 0) env.error("flush still busy 20,000 cycles after the relock");
    p = env.ctl.cycle + 2;
    env.pulse.shift_next(p);
    $display("[test] flush over by cycle %0d (relock + %0d), new lock pulse at %0d (relock + %0d)",
             flush_end, flush_end - r, p, p - r);
    env.bus.stall_pct = 30;

    // second lock
    length = cycles(at_max ? 300000 : 250000 + LATE_FIRST);
    env.plan(cfg2, p, p + length);
    env.sw.stop = 0;
    for (int c = 0; c < 2; c++) env.sw.restart_ring(c);
    post_rings(p + length + 100000);
    env.wait_until(p + 100);
    env.bus.rd(tba_pkg::REG_STATUS, v);
    if (!v[0]) env.error("not locked 100 cycles after the new pulse");
    if (at_max && v[1]) env.error("first commit after the new lock still pending");
    env.wait_until(p + length);

    // port after the relock: the old stream leaves by the output time r + 2,
    // then no valid until the new cadence, whose words are zero up to the
    // first gate of the new first frame
    drain_end = r + 2 + tba_pkg::L_OUT;
    i = env.mon.first_at(drain_end + 1);
    if (i > 0) $display("[test] last port word of the old stream in cycle %0d (relock + %0d)",
                        env.mon.cyc_q[i-1], env.mon.cyc_q[i-1] - r);
    if (i < env.mon.cyc_q.size() && env.mon.cyc_q[i] <= p)
      env.error($sformatf("DAC valid in cycle %0d between the relock at %0d and the new lock at %0d",
                          env.mon.cyc_q[i], r, p));
    first_gate = env.model.frame_start(0);
    for (int a = 0; a < 4; a++)
      if (env.model.frame_start(0) + 4 * cfg2.ant_delay[a] < first_gate)
        first_gate = env.model.frame_start(0) + 4 * cfg2.ant_delay[a];
    n_zero = 0;
    for (int k = i; k < env.mon.cyc_q.size() && env.mon.cyc_q[k] < first_gate; k++) begin
      if (env.mon.iq_q[k] != '0) begin
        env.error($sformatf("port word %h in cycle %0d after the relock, before the first gate at %0d",
                            env.mon.iq_q[k], env.mon.cyc_q[k], first_gate));
        break;
      end
      n_zero++;
    end
    if (i < env.mon.cyc_q.size())
      $display("[test] new cadence from cycle %0d (lock + %0d), %0d zero words before the first gate at %0d",
               env.mon.cyc_q[i], env.mon.cyc_q[i] - p, n_zero, first_gate);

    env.finish(p, p + length, 1, earlier);
    env.read_counters(cnt);
    counters_zero("end of run", 0, 6, cnt);
  endtask

  // WINDOW TABLE SWITCH AT FULL SCALE
  // Every symbol carries one tone at bin 64 near full scale (IFFT unshifted),
  // so the CP of symbol 0 equals the old symbol's kept suffix. At the first
  // frame boundary carrier 0 goes from a 32-tap to a 64-tap raised cosine and
  // carrier 1 from 64 to 24 taps. Antennas 0 and 1 carry one carrier at full
  // gain, antennas 2 and 3 both at half gain.
  task win_table_full(tba_cfg cfg);
    localparam int TONE_RB = 12;  // bin 64 of 15 RBs is subcarrier 153
    localparam int TONE_RE = 9;
    longint    p;
    tba_cfg    next;
    bit [31:0] cnt[13];
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{15, 15};
    cfg.fft_shift = '{11'h000, 11'h000};
    cfg.tdd = '{2'd0, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd0};
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    cfg.gain = '{16'h8000, 16'h0000, 16'h0000, 16'h8000, 16'h4000, 16'h4000, 16'h4000, 16'h4000};
    cfg.ant_delay = '{0, 5, 0, 63};
    cfg.set_window(0, 32);
    cfg.set_window(1, 64);
    next = cfg.copy();
    next.set_window(0, 64);
    next.set_window(1, 24);
    length = cycles(longint'(tba_pkg::FRAME_CYC) - cfg.advance + tba_pkg::FRAME_CYC + 16 * 4 * 2208 + 60000);
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 64);
    p = env.ctl.cycle + 400;
    env.plan(cfg, p, p + length, next);
    env.pulse.start(p);
    for (int c = 0; c < 2; c++) begin
      automatic int cc = c;
      fork
        post_tones(cc, p + length + 100000, TONE_RB * 12 + TONE_RE);
      join_none
    end
    env.commit_next(next);
    env.wait_until(p + length);
    env.finish(p, p + length);
    env.read_counters(cnt);
    counters_zero("full-scale tones", 8, 12, cnt);
  endtask

  // One tone per grid, 24,000 + j(-10,000) on RE index re of the range
  task post_tones(int c, longint horizon, int re);
    for (int k = 0; k < env.model.syms[c].size(); k++) begin
      tba_sym  s = env.model.syms[c][k];
      tba_desc d;
      if (!s.tx || s.start >= horizon) continue;
      d = env.desc_for(s);
      for (int g = 0; g < d.grids.size(); g++) begin
        for (int n = 0; n < d.grids[g].size(); n++) d.grids[g][n] = '0;
        d.grids[g][re] = {16'(-10000), 16'(24000)};
      end
      env.sw.post(d);
    end
  endtask
endclass
