class tba_tests;
  tba_env env;
  int     rb_list[6] = '{6, 15, 25, 50, 75, 100};
  int     dwpts_norm_list[4] = '{6592, 19760, 21952, 24144};
  int     dwpts_ext_list[4] = '{7680, 20480, 23040, 25600};
  longint length;

  function new(tba_env env);
    this.env = env;
  endfunction

  function longint cycles(longint dflt);
    longint v;
    if ($value$plusargs("cycles=%d", v)) return v;
    return dflt;
  endfunction

  function tba_cfg base_cfg();
    tba_cfg c = new();
    c.sfn_init = $urandom_range(1023);
    return c;
  endfunction

  // IFFT shift schedule per RB count from the interface specification
  function bit [10:0] shift_for(int n_rb);
    case (n_rb)
      6: return 11'h350;
      15: return 11'h361;
      25: return 11'h2D1;
      50: return 11'h35A;
      75: return 11'h353;
      default: return 11'h2AD;
    endcase
  endfunction

  // 8 dB above the expected RMS of the sum of the enabled carriers
  function int thresh_8db(tba_cfg c);
    real rms = 0.0;
    for (int k = 0; k < 2; k++)
      if (c.car_en[k]) begin
        int  shift = $countones(c.fft_shift[k]);
        real x = env.sw.amplitude * $sqrt(12.0 * c.n_rb[k]) / (2.0 ** shift);
        rms += x * x;
      end
    return $rtoi($sqrt(rms) * (10.0 ** (8.0 / 20.0)));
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
    for (int c = 0; c < 2; c++)
      if (cfg.car_en[c]) begin
        automatic int cc = c;
        fork
          env.post_all(cc, p + len + 100000);
        join_none
      end
    env.pulse.start(p);
  endtask

  task run(string name);
    longint p;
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
        cfg.car_en = '{1, 1};
        for (int c = 0; c < 2; c++) begin
          cfg.n_rb[c] = rb_list[$urandom_range(5)];
          cfg.fft_shift[c] = shift_for(cfg.n_rb[c]);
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
        cfg.fft_shift = '{shift_for(75), shift_for(15)};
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
        cfg.cfr_thresh[0] = 16'(thresh_8db(cfg));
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
        cfg.set_window(0, 64);
        cfg.cfr_bypass = 2'b00;
        cfg.cfr_thresh[0] = 16'(thresh_8db(cfg));
        cfg.cfr_thresh[1] = cfg.cfr_thresh[0];
        cfg.set_cfr_pulse(63, 0.16);
        length = cycles(16 * 30720 + 16 * 6592 + 100000);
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
      default: begin
        env.error({"unknown test ", name});
        env.summary(name);
        return;
      end
    endcase
    env.wait_until(p + length);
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
    tba_cfg    cfg2;
    cfg.car_en = '{1, 1};
    length = cycles(400000);
    epoch(cfg, 400000, 16, 40'h80_0000_1000, p1);
    env.wait_until(env.model.frame_start(0) + 150000 + $urandom_range(30000));
    env.sw.stop = 1;
    while (env.bus.busy) @(negedge env.ctl.clk);
    env.bus.write(tba_pkg::REG_CTRL, 32'h2, resp, r);
    $display("[test] relock in cycle %0d with %0d reads in flight", r, env.ddr.reads_open);
    env.pulse.shift_next(r + 30000);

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
    cfg2.fft_shift = '{shift_for(25), shift_for(100)};
    cfg2.cp_mask[0] = 10'b00_0000_0010;
    env.sw.write_config(cfg2);
    env.sw.commit();
    p = r + 30000;
    if (env.ctl.cycle + 400 > p) env.error("programming after the relock ran past the new pulse");
    env.plan(cfg2, p, p + length);
    for (int c = 0; c < 2; c++) begin
      automatic int cc = c;
      fork
        env.post_all(cc, p + length + 100000);
      join_none
    end
    env.wait_until(p + length);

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
    cfg.fft_shift[0] = shift_for(6);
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
    for (int c = 0; c < 2; c++) begin
      automatic int cc = c;
      fork
        env.post_all(cc, p + length + 100000);
      join_none
    end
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
    env.reset_and_access(20);
    env.sw.stop = 0;
    cfg2 = base_cfg();
    cfg2.car_en = '{1, 1};
    cfg2.n_rb = '{50, 75};
    cfg2.fft_shift = '{shift_for(50), shift_for(75)};
    cfg2.cp_mask[1] = 10'b11_1111_1111;
    cfg2.set_window(0, 8);
    env.ant_mode = '{0, 0, 0, 0};
    epoch(cfg2, length, 64, 40'h90_0000_2000, p);
    env.wait_until(p + length);
    if (env.mon.first_at(cut) != env.mon.first_at(p + 1))
      env.error($sformatf("DAC valid between the reset at %0d and the new lock at %0d", cut, p));
    env.finish(p, p + length);
    env.summary("reset");
  endtask
endclass
