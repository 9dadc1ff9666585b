class tba_tests extends tba_test_base;
  int rb_list[6] = '{6, 15, 25, 50, 75, 100};
  int dwpts_norm_list[4] = '{6592, 19760, 21952, 24144};
  int dwpts_ext_list[4] = '{7680, 20480, 23040, 25600};

  function new(tba_env env);
    super.new(env);
  endfunction

  function tba_cfg base_cfg();
    tba_cfg c = new();
    c.sfn_init = $urandom_range(1023);
    return c;
  endfunction

  // Reset, configure, post every descriptor of the run and lock; returns the pulse cycle
  task epoch(tba_cfg cfg, longint len, int ring_size, longint ring_base, output longint p);
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++)
      if (cfg.car_en[c]) env.sw.setup_ring(c, ring_base + 40'h1_0000 * c, ring_size);
    p = env.ctl.cycle + 400;
    $display("[test] programmed at %0d, lock pulse at %0d, run of %0d cycles", env.ctl.cycle, p, len);
    env.plan(cfg, p, p + len);
    post_rings(p + len + 100000, cfg.car_en);
    env.pulse.start(p);
  endtask

  task run(string name);
    longint p;
    int     below;
    tba_cfg cfg = base_cfg();
    $display("[test] %s", name);
    env.reset_and_access();
    repeat (8) @(negedge env.ctl.clk);
    case (name)
      "smoke": begin
        cfg.car_en[0] = 1;
        env.ant_mode = '{0, 1, 2, 0};
        length = cycles(600000);
        epoch(cfg, length, 64, 40'h80_0000_1000, p);
        // a stray pulse is counted and leaves the time base alone
        env.pulse.add(p + length / 2 + 1);
        env.model.cnt[6] = 1;
      end
      "full": begin
        cfg.car_en = '{1, 1};
        cfg.cp_mask[0] = 10'b00_0000_0010;
        cfg.cp_mask[1] = 10'b00_0000_0001;
        cfg.set_window(1, 32);
        env.sw.mod_order = 0;
        length = cycles(700000);
        epoch(cfg, length, 64, 40'h80_0000_1000, p);
      end
      "rand": begin
        int dw = $urandom_range(3);
        void'($value$plusargs("dwpts_config=%d", dw));
        cfg.car_en = '{1, 1};
        for (int c = 0; c < 2; c++) begin
          cfg.n_rb[c] = rb_list[$urandom_range(5)];
          cfg.fft_shift[c] = tba_cfg::shift_for(cfg.n_rb[c]);
          cfg.cp_mask[c] = 10'($urandom);
          cfg.nco[c] = $urandom_range(32'h6000_0000) - 32'h3000_0000;
          for (int a = 0; a < 4; a++) cfg.gain[2*a+c] = 16'($urandom_range(16'h8000, 16'h6000));
        end
        cfg.tdd[0] = 2'd1;
        cfg.tdd[1] = 2'd1;
        for (int sf = 2; sf < 10; sf++) cfg.tdd[sf] = 2'($urandom_range(2));
        cfg.dwpts_norm = dwpts_norm_list[dw];
        cfg.dwpts_ext = dwpts_ext_list[dw];
        foreach (cfg.ant_delay[a]) cfg.ant_delay[a] = $urandom_range(63);
        env.full_range = 0;
        length = cycles(16 * 30720 + 16 * cfg.dwpts_ext + 120000);
        epoch(cfg, length, 8, 40'h80_0000_1000, p);
      end
      "odd_rb": begin
        // an odd RB count puts the middle RB across DC
        cfg.car_en = '{1, 1};
        cfg.n_rb = '{75, 15};
        cfg.fft_shift = '{tba_cfg::shift_for(75), tba_cfg::shift_for(15)};
        cfg.nco[0] = 32'h0800_0000;
        cfg.nco[1] = 32'hF000_0000;
        env.end_at_middle = 1;
        length = cycles(500000);
        epoch(cfg, length, 64, 40'h80_0000_1000, p);
      end
      "cfr": begin
        cfg.car_en = '{1, 1};
        cfg.nco[0] = 32'hF000_0000;
        cfg.nco[1] = 32'h1000_0000;
        cfg.set_window(0, 16);
        cfg.set_window(1, 16);
        cfg.cfr_bypass = 2'b00;
        cfg.cfr_thresh[0] = thresh_db(cfg, 8.0);
        // a lower threshold in dB below the 8 dB one, enough peaks to use up the generators
        if ($value$plusargs("cfr_below=%d", below))
          cfg.cfr_thresh[0] = 16'($rtoi(cfg.cfr_thresh[0] * (10.0 ** (-below / 20.0))));
        cfg.cfr_thresh[1] = cfg.cfr_thresh[0];
        cfg.set_cfr_pulse(63, 0.16);
        length = cycles(700000);
        epoch(cfg, length, 64, 40'h80_0000_1000, p);
      end
      "cp_ext_win": begin
        cfg.car_en = '{1, 1};
        cfg.cp_mask[0] = 10'b00_0000_0010;
        cfg.set_window(0, 64);
        cfg.set_window(1, 64);
        cfg.nco[0] = 32'hE000_0000;
        cfg.nco[1] = 32'h2000_0000;
        length = cycles(760000);
        epoch(cfg, length, 64, 40'h80_0000_1000, p);
      end
      "dwpts": begin
        cfg.car_en = '{1, 1};
        cfg.tdd = '{2'd0, 2'd1, 2'd2, 2'd2, 2'd2, 2'd0, 2'd1, 2'd2, 2'd2, 2'd2};
        cfg.dwpts_norm = 6592;
        void'($value$plusargs("dwpts_norm=%d", cfg.dwpts_norm));
        cfg.set_window(0, 64);
        cfg.cfr_bypass = 2'b00;
        cfg.cfr_thresh[0] = thresh_db(cfg, 8.0);
        cfg.cfr_thresh[1] = cfg.cfr_thresh[0];
        cfg.set_cfr_pulse(63, 0.16);
        length = cycles(16 * 30720 + 16 * cfg.dwpts_norm + 100000);
        epoch(cfg, length, 64, 40'h80_0000_1000, p);
      end
      "reconfig": begin
        reconfig(cfg, p);
      end
      "relock": begin
        relock(cfg, p);
        return;
      end
      "bus_err": begin
        bus_errors(cfg, p);
      end
      "late_desc": begin
        late_desc(cfg, p);
      end
      "reset": begin
        reset_mid_traffic(cfg, p);
        return;
      end
      "frames20": begin
        frames(cfg);
        return;
      end
      "full_load": begin
        tba_timing_tests timing = new(env, this);
        timing.full_load(cfg);
        return;
      end
      "ring_abort": begin
        ring_abort(cfg);
        return;
      end
      "grid_late": begin
        grid_late(cfg, p);
      end
      "win_change": begin
        frame_change(cfg, "win", p);
      end
      "delay_change": begin
        frame_change(cfg, "delay", p);
      end
      "meters": begin
        meters(cfg);
        return;
      end
      "desc_lead_min": begin
        desc_lead_min(cfg, p);
      end
      "stream_smoke", "win_table", "cfr_switch": begin
        tba_table_tests tables = new(env);
        tables.run(name, cfg);
        return;
      end
      "reset_on_cadence", "stop_by_enable", "stop_by_abort", "abort_idle_ring": begin
        tba_ringstop_tests ringstop = new(env);
        ringstop.run(name, cfg);
        return;
      end
      "flush_idle_ring", "flush_abort_grid", "flush_abort_runs": begin
        tba_flush_tests flush = new(env);
        flush.run(name, cfg);
        return;
      end
      "relock_quick", "win_table_full": begin
        tba_limit_tests limits = new(env);
        limits.run(name, cfg);
        return;
      end
      "frame_changes": begin
        tba_frame_tests frame = new(env);
        frame.run(name, cfg);
        return;
      end
      "cfr_switch_s1", "cfr_switch_both": begin
        tba_cfr1_tests cfr1 = new(env);
        cfr1.run(name, cfg);
        return;
      end
      "crand": begin
        tba_tests_rand t = new(env);
        t.crand();
        return;
      end
      "stress": begin
        tba_stress_tests t = new(env);
        t.run();
        return;
      end
      "regmap", "regmap_commit": begin
        tba_regmap_tests t = new(env);
        t.run(name);
        return;
      end
      default: begin
        env.error({"unknown test ", name});
        env.summary(name);
        return;
      end
    endcase
    env.wait_until(p + length);
    if (name == "desc_lead_min") report_grid_slack();
    env.finish(p, p + length);
    env.summary(name);
  endtask

  // Symbol 5 of subframe 0 gets its doorbell one cycle after its deadline, and
  // symbol 8 exactly at its deadline.
  task late_desc(tba_cfg cfg, output longint p);
    tba_sym late;
    tba_sym on_time;
    int     k = 0;
    cfg.car_en[0] = 1;
    length = cycles(450000);
    env.sw.write_config(cfg);
    env.bus.wr(tba_pkg::REG_IRQ_ENABLE, 32'h3);
    env.sw.commit();
    env.sw.setup_ring(0, 40'h80_0000_1000, 64);
    p = env.ctl.cycle + 400;
    env.plan(cfg, p, p + length);
    env.pulse.start(p);
    for (int i = 0; i < env.model.syms[0].size(); i++) begin
      tba_sym s = env.model.syms[0][i];
      if (!s.tx || s.start >= p + length + 100000) continue;
      if (s.frame == 0 && s.sf == 0 && s.sym == 5) begin
        ring_at(s, s.deadline + 1);
        late = s;
      end else if (s.frame == 0 && s.sf == 0 && s.sym == 8) begin
        ring_at(s, s.deadline);
        on_time = s;
      end else if (s.frame == 0 && s.sf == 0 && s.sym == 9) begin
        // no RB: invalid, and the symbol is zero
        tba_desc d = env.desc_for(s);
        d.rb_cnt = 0;
        env.sw.post(d);
      end else env.sw.post(env.desc_for(s));
    end
    env.wait_until(p + length);
    check_irq();
  endtask

  // Missing and late descriptor raised their status bits and the interrupt
  task check_irq();
    bit [31:0] v;
    env.bus.rd(tba_pkg::REG_IRQ_STATUS, v);
    if (v[1:0] != 2'b11 || !v[tba_pkg::IRQ_LOCKED] || !v[tba_pkg::IRQ_COMMIT])
      env.error($sformatf("REG_IRQ_STATUS %h, expected missing, late, commit done and locked", v));
    if (env.ctl.irq !== 1'b1) env.error("o_irq low with missing and late descriptor enabled and pending");
    env.bus.wr(tba_pkg::REG_IRQ_STATUS, 32'h3);
    repeat (2) @(negedge env.ctl.clk);
    if (env.ctl.irq !== 1'b0) env.error("o_irq still high after the enabled status bits were cleared");
    env.bus.rd(tba_pkg::REG_IRQ_STATUS, v);
    if (v[1:0] != 2'b00 || !v[tba_pkg::IRQ_LOCKED]) env.error($sformatf("REG_IRQ_STATUS %h after clearing bits 1:0", v));
  endtask

  // Posts the descriptor of s silently and rings so that the doorbell takes effect at cycle at
  task ring_at(tba_sym s, longint at);
    tba_desc  d = env.desc_for(s);
    bit [1:0] resp;
    longint   effect;
    longint   start;
    int       lat;
    env.sw.post(d, 0);
    @(negedge env.ctl.clk);
    // measure the write latency with the old tail, a write that changes nothing
    env.bus.stall_pct = 0;
    start = env.ctl.cycle;
    env.bus.write(tba_pkg::REG_RING_BASE + tba_pkg::RING_TAIL,
                  (env.sw.tail[0] + env.sw.ring_size[0] - 1) % env.sw.ring_size[0], resp, effect);
    lat = int'(effect - start);
    if (env.ctl.cycle >= at - lat) env.error("too late to place the doorbell");
    env.wait_until(at - lat);
    env.sw.ring(0, d);
    env.bus.stall_pct = 30;
    if (d.visible != at)
      env.error($sformatf("doorbell for sf %0d sym %0d took effect at %0d, wanted %0d (deadline %0d)",
                          s.sf, s.sym, d.visible, at, s.deadline));
    else
      $display("[test] doorbell for sf %0d sym %0d at %0d, deadline %0d", s.sf, s.sym, at, s.deadline);
  endtask

  // RELOCK command in mid-traffic, rings restarted at their heads, lock at a new pulse
  task relock(tba_cfg cfg, output longint p);
    longint    p1;
    longint    r;
    bit [1:0]  resp;
    bit [31:0] v;
    int        earlier[13];
    int        offset;
    tba_cfg    cfg2;
    cfg.car_en = '{1, 1};
    length = cycles(400000);
    epoch(cfg, 400000, 16, 40'h80_0000_1000, p1);
    env.wait_until(env.model.frame_start(0) + 150000 + $urandom_range(30000));
    env.sw.stop = 1;
    while (env.bus.busy) @(negedge env.ctl.clk);
    env.bus.write(tba_pkg::REG_CTRL, 32'h2, resp, r);
    $display("[test] relock in cycle %0d with %0d reads in flight", r, env.ddr.reads_open);
    // +relock_offset=N keeps the old pulse train, moved by N cycles, for the new lock
    p = r + 30000;
    if ($value$plusargs("relock_offset=%d", offset))
      p = p1 + ((p - p1 + tba_pkg::FRAME_CYC - 1) / tba_pkg::FRAME_CYC) * tba_pkg::FRAME_CYC + offset;
    env.pulse.shift_next(p);
    $display("[test] new lock pulse at %0d, %0d cycles after the first", p, p - p1);

    // the first lock up to the relock, then silence until the new lock
    env.model.horizon = r;
    for (int c = 0; c < 2; c++) env.model.match(env.sw.descs[c], c);
    earlier = env.model.cnt;
    env.sb.check(p1, r + tba_pkg::L_OUT);
    env.sw.stop = 0;
    // software waits for the flush to end before it enables the rings again
    do begin
      env.bus.rd(tba_pkg::REG_STATUS, v);
      if (v[0]) env.error("still locked after the relock");
    end while (v[2] && env.ctl.cycle < r + 20000);
    if (v[2]) env.error("flush still busy 20,000 cycles after the relock");
    $display("[test] flush over by cycle %0d", env.ctl.cycle);
    for (int c = 0; c < 2; c++) env.sw.restart_ring(c);

    cfg2 = base_cfg();
    cfg2.car_en = '{1, 1};
    cfg2.n_rb = '{25, 100};
    cfg2.fft_shift = '{tba_cfg::shift_for(25), tba_cfg::shift_for(100)};
    cfg2.cp_mask[0] = 10'b00_0000_0010;
    env.sw.write_config(cfg2);
    env.sw.commit();
    if (env.ctl.cycle + 400 > p) env.error("programming after the relock ran past the new pulse");
    env.plan(cfg2, p, p + length);
    post_rings(p + length + 100000);
    env.wait_until(p + length);
    env.cov.cg_relock.sample((p - p1) % tba_pkg::FRAME_CYC);

    // valid stops after the flush and comes back only after the new lock
    begin
      int i = env.mon.first_at(r + tba_pkg::L_OUT + 16);
      if (i < env.mon.cyc_q.size() && env.mon.cyc_q[i] <= p)
        env.error($sformatf("DAC valid at %0d between the relock at %0d and the new lock at %0d",
                            env.mon.cyc_q[i], r, p));
    end
    for (int i = env.mon.first_at(r + 2 + tba_pkg::L_OUT); i < env.mon.first_at(p); i++)
      if (env.mon.iq_q[i] != '0) begin
        env.error($sformatf("DAC sample %h at %0d after the flush", env.mon.iq_q[i], env.mon.cyc_q[i]));
        break;
      end
    env.finish(p, p + length, 1, earlier);
    env.summary("relock");
  endtask

  // SLVERR on one grid beat of carrier 0 antenna 2, on a descriptor read of
  // carrier 1 and on a status write of carrier 0
  task bus_errors(tba_cfg cfg, output longint p);
    cfg.car_en = '{1, 1};
    length = cycles(600000);
    env.sw.write_config(cfg);
    env.sw.commit();
    env.sw.setup_ring(0, 40'h80_0000_1000, 64);
    env.sw.setup_ring(1, 40'h80_0001_1000, 64);
    p = env.ctl.cycle + 400;
    env.plan(cfg, p, p + length);
    env.pulse.start(p);
    for (int i = 0; i < env.model.syms[0].size(); i++)
      for (int c = 0; c < 2; c++) begin
        tba_sym  s = env.model.syms[c][i];
        tba_desc d;
        if (!s.tx || s.start >= p + length + 100000) continue;
        d = env.desc_for(s);
        if (s.frame == 0 && s.sf == 0 && s.sym == 3 && c == 0) d.grid_err[2] = 1;
        if (s.frame == 0 && s.sf == 0 && s.sym == 6 && c == 1) d.rd_err = 1;
        if (s.frame == 0 && s.sf == 0 && s.sym == 9 && c == 0) d.wr_err = 1;
        env.sw.post(d, 0);
        if (d.grid_err[2]) env.ddr.rd_err[(d.grid_addr[2] >> 4) + 100] = 1;
        if (d.rd_err) env.ddr.rd_err[d.ddr_addr >> 4] = 1;
        if (d.wr_err) env.ddr.wr_err[(d.ddr_addr + 48) >> 4] = 1;
        env.sw.ring(c, d);
      end
  endtask

  // Carrier 0 goes from 6 to 100 RBs at the first frame boundary while carrier 1
  // runs on. Subframes 2 to 9 are uplink to keep the long frame cheap.
  task reconfig(tba_cfg cfg, output longint p);
    tba_cfg next;
    longint boundary;
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{6, 100};
    cfg.fft_shift[0] = tba_cfg::shift_for(6);
    cfg.tdd = '{2'd0, 2'd1, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2};
    cfg.dwpts_norm = 24144;
    next = cfg.copy();
    next.n_rb[0] = 100;
    next.fft_shift[0] = tba_pkg::FFT_SHIFT_DEFAULT;
    length = cycles(4915200 + 66517 + 200000);
    env.sw.write_config(cfg);
    env.sw.commit();
    env.sw.setup_ring(0, 40'h80_0000_1000, 64);
    env.sw.setup_ring(1, 40'h80_0001_1000, 64);
    p = env.ctl.cycle + 400;
    env.plan(cfg, p, p + length, next);
    post_rings(p + length + 100000);
    env.pulse.start(p);
    // the pulse of the next frame comes one cycle late: one missing and one bad pulse
    env.pulse.add(p + 4915200 + 1);
    env.model.cnt[6] = 2;
    // new shadow after the first commit, well before the next record-time boundary
    env.wait_until(env.model.frame_start(0) + 20000);
    env.bus.wr(tba_pkg::REG_CAR_BASE + tba_pkg::CAR_CTRL, {17'd0, 7'd100, 7'd0, 1'b1});
    env.bus.wr(tba_pkg::REG_CAR_BASE + tba_pkg::CAR_FFT_SHIFT, {21'd0, next.fft_shift[0]});
    env.sw.commit();
    boundary = env.model.frame_start(1) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD;
    env.pulse.drop_next();
    env.wait_until(boundary + 100);
    begin
      bit [31:0] v;
      env.bus.rd(tba_pkg::REG_STATUS, v);
      if (v[1]) env.error("commit still pending after the second frame boundary");
    end
  endtask

  // Block reset with reads in flight, new settings and rings, relock at a new pulse
  task reset_mid_traffic(tba_cfg cfg, output longint p);
    longint p1;
    longint cut;
    longint reset_at;
    tba_cfg cfg2;
    cfg.car_en = '{1, 1};
    length = cycles(400000);
    epoch(cfg, 260000, 64, 40'h80_0000_1000, p1);
    env.wait_until(env.model.frame_start(0) + 120000);
    repeat (50000) begin
      if (env.ddr.reads_open >= 3) break;
      @(negedge env.ctl.clk);
    end
    if (env.ddr.reads_open == 0) env.error("no read in flight at the reset");
    cut = env.ctl.cycle;
    $display("[test] reset at %0d with %0d reads and %0d writes in flight", cut, env.ddr.reads_open,
             env.ddr.writes_open);
    env.model.horizon = cut - 30000;
    for (int c = 0; c < 2; c++) env.model.match(env.sw.descs[c], c);
    env.sb.check(p1, cut - 2000);
    env.pulse.next_pulse = -1;
    env.sw.stop = 1;
    while (env.bus.busy) @(negedge env.ctl.clk);
    // The block runs on until the reset is driven at the next negedge, and its
    // first reset cycle may still show valid, so the quiet window starts after it.
    reset_at = env.ctl.cycle + 2;
    env.reset_and_access(20);
    env.sw.stop = 0;
    cfg2 = base_cfg();
    cfg2.car_en = '{1, 1};
    cfg2.n_rb = '{50, 75};
    cfg2.fft_shift = '{tba_cfg::shift_for(50), tba_cfg::shift_for(75)};
    cfg2.cp_mask[1] = 10'b11_1111_1111;
    cfg2.set_window(0, 8);
    env.ant_mode = '{0, 0, 0, 0};
    epoch(cfg2, length, 64, 40'h90_0000_2000, p);
    env.wait_until(p + length);
    if (env.mon.first_at(reset_at) != env.mon.first_at(p + 1))
      env.error($sformatf("DAC valid at %0d between the reset at %0d and the new lock at %0d",
                          env.mon.cyc_q[env.mon.first_at(reset_at)], reset_at, p));
    env.finish(p, p + length);
    env.summary("reset");
  endtask

  // TIMING OVER MANY FRAMES
  // Full load on both carriers and all antennas for +frames=N frames (20 by
  // default), checked piece by piece by the stream checker while it runs. Subframes alternate so that many symbols
  // follow a gap or end before one, where their first and last samples are
  // exact, and each frame moves the DwPTS end to cut a different symbol.
  // Antenna 0 carries carrier 0 alone and antenna 1 carrier 1 alone.
  task frames(tba_cfg cfg);
    int     n_frames = 20;
    longint p;
    tba_cfg banks[$];
    string  names[7] = '{"missing_desc", "late_desc", "invalid_desc", "grid_late", "bus_err",
                         "late_sym", "pulse_err"};
    bit [31:0] v[13];
    void'($value$plusargs("frames=%d", n_frames));
    cfg.car_en = '{1, 1};
    cfg.tdd = '{2'd1, 2'd1, 2'd2, 2'd0, 2'd1, 2'd0, 2'd0, 2'd1, 2'd2, 2'd0};
    cfg.cp_mask[0] = 10'b00_1000_0000;
    cfg.cp_mask[1] = 10'b00_0001_1001;
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    cfg.gain[1] = 16'h0000;
    cfg.gain[2] = 16'h0000;
    cfg.dwpts_norm = 6592;
    cfg.dwpts_ext = 7680;
    banks.push_back(cfg);
    for (int f = 1; f <= n_frames; f++) begin
      tba_cfg b = cfg.copy();
      b.dwpts_norm = 6592 + 1100 * f;
      b.dwpts_ext = 7680 + 1100 * f;
      banks.push_back(b);
    end
    length = cycles(longint'(tba_pkg::FRAME_CYC) - cfg.advance + longint'(n_frames) * tba_pkg::FRAME_CYC + 40000);
    env.capture_dir = "";
    env.sw.write_config(cfg);
    env.sw.commit();
    env.sw.setup_ring(0, 40'h80_0000_1000, 64);
    env.sw.setup_ring(1, 40'h80_0001_1000, 64);
    p = env.ctl.cycle + 400;
    $display("[test] %0d frames, lock pulse at %0d, run of %0d cycles", n_frames, p, length);
    env.plan(cfg, p, p + length);
    env.model.banks = banks;
    env.model.build(p + length);
    post_rings(p + length + 100000);
    env.pulse.start(p);
    // the DwPTS of frame f is written after the commit of frame f - 1
    fork
      for (int f = 1; f <= n_frames; f++) begin
        if (env.model.frame_start(f) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD > p + length - 2000) break;
        env.wait_until(env.model.frame_start(f - 1) + 20000);
        env.bus.wr(tba_pkg::REG_DWPTS_NORM, banks[f].dwpts_norm);
        env.bus.wr(tba_pkg::REG_DWPTS_EXT, banks[f].dwpts_ext);
        env.sw.commit();
      end
    join_none
    env.stream_check(p + length);
    env.wait_until(p + length);

    // the target asks for no missing, late or zeroed symbol at all
    for (int c = 0; c < 2; c++) env.model.match(env.all_descs(c), c);
    for (int i = 0; i < 7; i++)
      if (env.model.cnt[i] != 0)
        env.error($sformatf("the stimulus itself causes %0d %s events", env.model.cnt[i], names[i]));
    env.finish(p, p + length, 1, '{default: 0}, 0);
    $display("[test] %0d frames: first samples after a gap %0d, last samples before a gap %0d, symbols with energy %0d, zero samples %0d",
             n_frames, env.sb.n_first, env.sb.n_last, env.sb.n_energy, env.sb.n_checked_zero);
    env.summary("frames20");
  endtask

  // Programs cfg, enables the rings of the enabled carriers and plans a lock
  // 400 cycles later without posting anything
  task setup(tba_cfg cfg, longint len, output longint p, input tba_cfg later = null);
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++)
      if (cfg.car_en[c]) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 64);
    p = env.ctl.cycle + 400;
    $display("[test] programmed at %0d, lock pulse at %0d, run of %0d cycles", env.ctl.cycle, p, len);
    env.plan(cfg, p, p + len, later);
    env.pulse.start(p);
  endtask

  function bit [11:0] ring_reg(int c, bit [11:0] offset);
    return tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE + offset;
  endfunction

  // Reads of ring 1's descriptors and grids open in cycle at
  function int ring1_reads(longint at);
    longint unsigned grid_lo = env.sw.grid_region + 4 * 1024 * 16384;
    return env.ddr.reads_open_at(at, grid_lo, grid_lo + 4 * 1024 * 16384) +
           env.ddr.reads_open_at(at, env.sw.ring_base[1], env.sw.ring_base[1] + 64 * env.sw.ring_size[1]);
  endfunction

  // RING ABORT
  // Carrier 1's ring is aborted in mid-traffic and restarted between two
  // descriptor deadlines. Antenna 1 carries carrier 1 alone, so its aborted
  // symbols must be exact zeros there.
  task ring_abort(tba_cfg cfg);
    longint    p;
    longint    u;
    longint    run;
    longint    t;
    longint    from;
    bit [1:0]  resp;
    bit [31:0] v;
    int        n_aborted = 0;
    cfg.car_en = '{1, 1};
    cfg.gain[2] = 16'h0000;
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    length = cycles(1_100_000);
    env.ddr.record_bursts = 1;
    env.bus.wr(tba_pkg::REG_IRQ_ENABLE, 32'(1) << tba_pkg::IRQ_RING1_IDLE);
    setup(cfg, length, p);
    post_rings(p + length + 100000);

    // abort in mid-traffic
    env.wait_until(env.model.frame_start(0) + 150000 + $urandom_range(20000));
    // wait for reads of ring 1 itself
    repeat (30000) begin
      if (env.ddr.reads_open >= 4 && ring1_reads(env.ctl.cycle) >= 2) break;
      @(negedge env.ctl.clk);
    end
    env.sw.hold[1] = 1;
    env.bus.write(ring_reg(1, tba_pkg::RING_CTRL), 32'h3, resp, u);
    $display("[test] ring 1 abort in cycle %0d with %0d reads in flight", u, env.ddr.reads_open);
    env.model.abort_at[1] = u;
    begin
      int n_open = ring1_reads(u);
      $display("[test] %0d of them read for ring 1", n_open);
      env.cov.cg_ring_abort.sample(n_open, 0);
    end
    do env.bus.rd(ring_reg(1, tba_pkg::RING_STATUS), v);
    while (v[1:0] != tba_pkg::RING_IDLE && env.ctl.cycle < u + 60000);
    if (v[1:0] != tba_pkg::RING_IDLE) env.error("ring 1 not idle 60,000 cycles after its abort");
    $display("[test] ring 1 idle by cycle %0d", env.ctl.cycle);
    env.bus.rd(ring_reg(0, tba_pkg::RING_STATUS), v);
    if (v[1:0] != tba_pkg::RING_RUNNING) env.error($sformatf("ring 0 state %0d after the abort of ring 1", v[1:0]));
    env.bus.rd(tba_pkg::REG_IRQ_STATUS, v);
    if (!v[tba_pkg::IRQ_RING1_IDLE] || v[tba_pkg::IRQ_RING0_IDLE])
      env.error($sformatf("REG_IRQ_STATUS %h after the abort, expected RING1_IDLE alone of the ring bits", v));
    if (env.ctl.irq !== 1'b1) env.error("o_irq low with RING1_IDLE enabled and set");
    env.bus.wr(tba_pkg::REG_IRQ_STATUS, 32'(1) << tba_pkg::IRQ_RING1_IDLE);
    repeat (2) @(negedge env.ctl.clk);
    if (env.ctl.irq !== 1'b0) env.error("o_irq still high after RING1_IDLE was cleared");

    // restart well away from any descriptor deadline of carrier 1
    t = u + 100000;
    foreach (env.model.syms[1][i]) begin
      tba_sym s = env.model.syms[1][i];
      if (s.tx && s.deadline > t - 3000 && s.deadline < t + 10000) t = s.deadline + 3000;
    end
    env.wait_until(t);
    env.sw.read_head(1);
    env.sw.tail[1] = env.sw.head[1];
    env.bus.wr(ring_reg(1, tba_pkg::RING_TAIL), env.sw.tail[1]);
    env.bus.wr(ring_reg(1, tba_pkg::RING_CTRL), 32'h0);
    env.bus.write(ring_reg(1, tba_pkg::RING_CTRL), 32'h1, resp, run);
    env.model.run_again[1] = run;
    foreach (env.model.syms[1][i])
      if (env.model.syms[1][i].tx && env.model.syms[1][i].deadline > run - 1000 &&
          env.model.syms[1][i].deadline < run + 1000)
        env.error("the restart came too close to a descriptor deadline");
    $display("[test] ring 1 enabled again in cycle %0d, head %0d", run, env.sw.head[1]);
    foreach (env.sw.descs[1][i]) env.sw.old_descs[1].push_back(env.sw.descs[1][i]);
    env.sw.descs[1].delete();
    env.sw.hold[1] = 0;
    fork
      foreach (env.model.syms[1][i]) begin
        tba_sym  s = env.model.syms[1][i];
        tba_desc d;
        if (!s.tx || s.deadline <= run || s.start >= p + length + 100000) continue;
        d = env.desc_for(s);
        d.after_restart = 1;
        env.sw.post(d);
      end
    join_none
    env.wait_until(p + length);

    // samples of the symbols left unsettled are checked for their gates only,
    // and the capture starts after the last of them
    from = p;
    foreach (env.model.syms[1][i]) begin
      tba_sym s = env.model.syms[1][i];
      if (s.tx && env.model.abort_band(s) == 1 && s.start + 16 * s.gate_len + 400 > from)
        from = s.start + 16 * s.gate_len + 400;
    end
    for (int c = 0; c < 2; c++) env.model.match(env.all_descs(c), c);
    env.sb.check(p, from);
    env.finish(from, p + length);

    // descriptors of ring 1 that the abort overtook: aborted or never written
    foreach (env.sw.old_descs[1][i]) begin
      tba_desc   d = env.sw.old_descs[1][i];
      tba_sym    s = env.model.find(d);
      bit [31:0] st = env.sw.status_of(d);
      int        band = (s == null) ? 2 : env.model.abort_band(s);
      if (d.used || band == 0) continue;
      if (st[31] && st[30:12] == '0 && st[7:0] == tba_pkg::DSTAT_ABORTED) n_aborted++;
      else if (!(st == 32'd0 && band >= 2) && !(band == 1 && st == {1'b1, 23'd0, 8'(tba_pkg::DSTAT_DONE)}))
        env.error($sformatf("ring 1 descriptor %0d (sf %0d sym %0d, band %0d) has status %h after the abort",
                            d.ring_idx, d.sf, d.sym, band, st));
    end
    $display("[test] %0d descriptors of ring 1 with status aborted", n_aborted);
    if (n_aborted == 0) env.error("no descriptor of ring 1 got status aborted");
    begin
      int n_zero = 0;
      int n_after = 0;
      foreach (env.model.syms[1][i]) begin
        if (env.model.syms[1][i].why == "ring abort") n_zero++;
        if (env.model.syms[1][i].tx && env.model.abort_band(env.model.syms[1][i]) == 3 &&
            env.model.syms[1][i].desc != null && env.model.syms[1][i].start < p + length)
          n_after++;
      end
      $display("[test] carrier 1: %0d symbols zeroed by the abort, %0d served after the restart", n_zero, n_after);
      if (n_zero == 0 || n_after == 0) env.error("the run covers no aborted or no restarted symbol");
      else env.cov.cg_ring_abort.sample(0, 1);
    end
    env.summary("ring_abort");
  endtask

  // GRID LATE
  // The last burst of one grid (carrier 1, antenna 3) is held in DDR until
  // after its grid deadline. Antenna 3 carries carrier 1 alone.
  task grid_late(tba_cfg cfg, output longint p);
    cfg.car_en = '{1, 1};
    cfg.gain[6] = 16'h0000;
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    length = cycles(700000);
    setup(cfg, length, p);
    fork
      env.post_all(0, p + length + 100000);
    join_none
    fork
      foreach (env.model.syms[1][i]) begin
        tba_sym  s = env.model.syms[1][i];
        tba_desc d;
        if (!s.tx || s.start >= p + length + 100000) continue;
        d = env.desc_for(s);
        if (s.frame == 0 && s.sf == 0 && s.sym == 5) begin
          longint grid_deadline = s.start - tba_pkg::L_OUT - tba_pkg::GRID_LEAD;
          d.grid_late[3] = 1;
          env.sw.post(d, 0);
          env.ddr.hold_until[(d.grid_addr[3] + 48 * d.rb_cnt - 16) >> 4] = grid_deadline + 300;
          $display("[test] grid of sf 0 sym 5 antenna 3 held until %0d, deadline %0d", grid_deadline + 300,
                   grid_deadline);
          env.sw.ring(1, d);
        end else env.sw.post(d);
      end
    join_none
  endtask

  // FRAME BOUNDARY CHANGES
  // Subframes 9 of frame 0 and 0 of frame 1 are sent, the rest is uplink.
  // "win": carrier 0 goes from W = 0 to 64, carrier 1 keeps W = 32 with a new
  // table. "delay": antenna delays grow, shrink by a little and by a lot.
  task frame_change(tba_cfg cfg, string kind, output longint p);
    tba_cfg next;
    cfg.car_en = '{1, 1};
    cfg.tdd = '{2'd0, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd0};
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    if (kind == "win") cfg.set_window(1, 32);
    else cfg.ant_delay = '{0, 8, 63, 20};
    next = cfg.copy();
    if (kind == "win") begin
      next.set_window(0, 64);
      next.set_window_linear(1, 32);
      next.nco[0] = 32'hF400_0000;
    end else next.ant_delay = '{8, 0, 10, 20};
    length = cycles(longint'(tba_pkg::FRAME_CYC) - cfg.advance + tba_pkg::FRAME_CYC + 16 * 30720 + 60000);
    setup(cfg, length, p, next);
    post_rings(p + length + 100000);
    env.commit_next(next);
  endtask

  // METERS
  // Power windows are read while symbols play, peak and clip counts in the
  // guard periods, where the port is silent and no sample can straddle a read
  // or a clear.
  task meters(tba_cfg cfg);
    longint p;
    longint base;
    longint cleared_at[2][4];
    bit [31:0] v;
    cfg.car_en = '{1, 1};
    cfg.tdd = '{2'd1, 2'd1, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2};
    cfg.dwpts_norm = 6592;
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    cfg.ant_delay = '{0, 5, 0, 33};
    cfg.meter_log2 = 10;
    cfg.clip_level = 16'd6000;
    length = cycles(longint'(tba_pkg::FRAME_CYC) - cfg.advance + 2 * 16 * 30720 - 20000);
    setup(cfg, length, p);
    post_rings(p + length + 100000);
    base = env.model.frame_start(0);
    foreach (cleared_at[k, a]) cleared_at[k][a] = p;

    for (int sf = 0; sf < 2; sf++) begin
      env.wait_until(base + 16 * 30720 * sf + 40000);
      for (int a = 0; a < 4; a++) check_power(a, base + 4 * cfg.ant_delay[a], cfg.meter_log2);
      env.wait_until(base + 16 * 30720 * sf + 16 * 6592 + 2000);
      for (int a = 0; a < 4; a++) begin
        check_power(a, base + 4 * cfg.ant_delay[a], cfg.meter_log2);
        check_peak_clip(a, cleared_at[0][a], cleared_at[1][a], cfg.clip_level);
      end
      check_sat_dac(cfg.clip_level);
      // clear peak on antennas 0 and 2 and the clip count on 1 and 2
      if (sf == 0)
        for (int a = 0; a < 4; a++) begin
          bit [1:0] resp;
          if (a == 0 || a == 2)
            env.bus.write(tba_pkg::REG_METER_BASE + 12'(16 * a) + tba_pkg::METER_PEAK, 32'h1, resp, cleared_at[0][a]);
          if (a == 1 || a == 2)
            env.bus.write(tba_pkg::REG_METER_BASE + 12'(16 * a) + tba_pkg::METER_CLIP, 32'h1, resp, cleared_at[1][a]);
        end
    end
    env.wait_until(p + length);
    env.finish(p, p + length);
    env.summary("meters");
  endtask

  // Reads power HI, LO, HI and compares with the last complete window on the
  // port before the cycle the read takes its value
  task check_power(int a, longint marker, int log2);
    bit [31:0] hi0;
    bit [31:0] lo;
    bit [31:0] hi1;
    longint    taken;
    longint    win = 4 * (longint'(1) << log2);
    longint    j;
    longint    first;
    bit [47:0] exp = '0;
    bit [11:0] base = tba_pkg::REG_METER_BASE + 12'(16 * a);
    do begin
      // keep away from the window edges
      while ((env.ctl.cycle - marker) % win < 200 || (env.ctl.cycle - marker) % win > win - 300)
        @(negedge env.ctl.clk);
      env.bus.rd(base + tba_pkg::METER_POWER_HI, hi0);
      env.bus.rd(base + tba_pkg::METER_POWER_LO, lo);
      taken = env.bus.last_ar + 1;
      env.bus.rd(base + tba_pkg::METER_POWER_HI, hi1);
    end while (hi0 != hi1);
    j = (taken + 1 - marker) / win - 1;
    first = marker + j * win;
    for (int i = env.mon.first_at(first); i < env.mon.cyc_q.size() && env.mon.cyc_q[i] < first + win; i++) begin
      bit [31:0] w = tba_dac_monitor::lane(env.mon.iq_q[i], a);
      int        re = int'($signed(w[15:0]));
      int        im = int'($signed(w[31:16]));
      exp += 48'(re * re + im * im);
    end
    if ({hi1[15:0], lo} != exp)
      env.error($sformatf("antenna %0d power %0d read at %0d, window from %0d gives %0d", a, {hi1[15:0], lo},
                          taken, first, exp));
    else $display("[test] antenna %0d power %0d over the window from %0d", a, exp, first);
  endtask

  task check_peak_clip(int a, longint peak_from, longint clip_from, bit [15:0] level);
    bit [31:0] peak;
    bit [31:0] clip;
    longint    taken_peak;
    longint    taken_clip;
    bit [31:0] exp_peak = 0;
    bit [31:0] exp_clip = 0;
    bit [11:0] base = tba_pkg::REG_METER_BASE + 12'(16 * a);
    int        lv = int'(level);
    env.bus.rd(base + tba_pkg::METER_PEAK, peak);
    taken_peak = env.bus.last_ar + 1;
    env.bus.rd(base + tba_pkg::METER_CLIP, clip);
    taken_clip = env.bus.last_ar + 1;
    for (int i = 0; i < env.mon.cyc_q.size(); i++) begin
      bit [31:0] w = tba_dac_monitor::lane(env.mon.iq_q[i], a);
      int        re = int'($signed(w[15:0]));
      int        im = int'($signed(w[31:16]));
      longint    c = env.mon.cyc_q[i];
      if (c >= peak_from && c <= taken_peak - 3 && 32'(re * re + im * im) > exp_peak) exp_peak = 32'(re * re + im * im);
      if (c >= clip_from && c <= taken_clip - 3 && (re >= lv || -re >= lv || im >= lv || -im >= lv))
        exp_clip++;
    end
    if (peak != exp_peak) env.error($sformatf("antenna %0d peak %0d, samples give %0d", a, peak, exp_peak));
    if (clip != exp_clip) env.error($sformatf("antenna %0d clip count %0d, samples give %0d", a, clip, exp_clip));
    $display("[test] antenna %0d peak %0d (expected %0d), clips %0d (expected %0d)", a, peak, exp_peak, clip, exp_clip);
    if (exp_clip == 0) env.error($sformatf("antenna %0d: no clipped sample, the clip level is too high", a));
  endtask

  // The DAC saturation counter counts every clipped sample since reset. Samples
  // the monitor saw before the lock come from the random start state ahead of
  // the first reset and are left out.
  task check_sat_dac(bit [15:0] level);
    bit [31:0] n;
    longint    exp = 0;
    int        lv = int'(level);
    env.bus.rd(tba_pkg::REG_CNT_BASE + 12'(4 * 12), n);
    foreach (env.mon.cyc_q[i])
      for (int a = 0; a < 4; a++) begin
        bit [31:0] w = tba_dac_monitor::lane(env.mon.iq_q[i], a);
        int        re = int'($signed(w[15:0]));
        int        im = int'($signed(w[31:16]));
        if (env.mon.cyc_q[i] >= env.model.p && (re >= lv || -re >= lv || im >= lv || -im >= lv)) exp++;
      end
    if (n != exp) env.error($sformatf("DAC saturation counter %0d, clipped samples %0d", n, exp));
    else $display("[test] DAC saturation counter %0d", n);
  endtask

  // MINIMUM DESC_LEAD
  // DESC_LEAD at its documented minimum, every read at 983 cycles with no
  // stall of the DDR side, and each doorbell just at its descriptor deadline:
  // carrier 0's a few cycles before, carrier 1's in the deadline cycle.
  task desc_lead_min(tba_cfg cfg, output longint p);
    bit [1:0] resp;
    longint   start;
    longint   effect;
    int       lat;
    cfg.car_en = '{1, 1};
    cfg.desc_lead = 8704;
    env.ddr.lat_min = 983;
    env.ddr.lat_max = 983;
    env.ddr.ready_pct = 100;
    env.ddr.gap_pct = 0;
    env.ddr.record_beats = 1;
    length = cycles(1_000_000);
    setup(cfg, length, p);
    env.bus.stall_pct = 0;
    @(negedge env.ctl.clk);
    start = env.ctl.cycle;
    env.bus.write(ring_reg(0, tba_pkg::RING_TAIL), 0, resp, effect);
    lat = int'(effect - start);
    fork
      foreach (env.model.syms[0][i]) begin
        tba_sym  s0 = env.model.syms[0][i];
        tba_sym  s1 = env.model.by_tag[1][env.model.tag_key(s0.sfn, s0.sf, s0.sym)];
        tba_desc d0;
        tba_desc d1;
        if (!s0.tx || s0.deadline >= p + length) continue;
        if (s1.deadline != s0.deadline) env.error("carriers not aligned");
        env.wait_until(s0.deadline - 3000);
        d0 = env.desc_for(s0);
        d1 = env.desc_for(s1);
        env.sw.post(d0, 0);
        env.sw.post(d1, 0);
        env.wait_until(s0.deadline - 2 * lat - 8);
        env.sw.ring(0, d0);
        env.wait_until(s1.deadline - lat);
        env.sw.ring(1, d1);
        if (d0.visible > s0.deadline || d1.visible != s1.deadline)
          env.error($sformatf("doorbells at %0d and %0d for the deadline %0d", d0.visible, d1.visible, s1.deadline));
      end
    join_none
  endtask

  // Least margin between the last grid beat of a symbol and its grid deadline
  function void report_grid_slack();
    longint worst = 1 << 40;
    int     n = 0;
    for (int c = 0; c < 2; c++) env.model.match(env.all_descs(c), c);
    for (int c = 0; c < 2; c++)
      foreach (env.sw.descs[c][i]) begin
        tba_desc d = env.sw.descs[c][i];
        tba_sym  s = env.model.find(d);
        longint  last = 0;
        if (s == null || s.desc != d) continue;
        for (int a = 0; a < 4; a++) begin
          longint unsigned w = (d.grid_addr[a] + 48 * d.rb_cnt - 16) >> 4;
          if (env.ddr.beat_at.exists(w) && env.ddr.beat_at[w] > last) last = env.ddr.beat_at[w];
        end
        if (last == 0) continue;
        n++;
        if (s.start - tba_pkg::L_OUT - tba_pkg::GRID_LEAD - last < worst)
          worst = s.start - tba_pkg::L_OUT - tba_pkg::GRID_LEAD - last;
      end
    $display("[test] %0d symbols: last grid beat at least %0d cycles before the grid deadline", n, worst);
  endfunction
endclass
