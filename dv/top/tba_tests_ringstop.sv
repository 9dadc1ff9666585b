class tba_ringstop_tests extends tba_test_base;
  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "reset_on_cadence": reset_on_cadence(cfg);
      "stop_by_enable": stop_in_burst(cfg, 32'h0);
      "stop_by_abort": stop_in_burst(cfg, 32'h3);
      "abort_idle_ring": abort_idle_ring(cfg);
      default: env.error({"unknown ring stop test ", name});
    endcase
    env.summary(name);
  endtask

  // RESET ON THE DAC CADENCE
  // One lock per phase of the 4-cycle DAC grid, each ended by a reset whose
  // first cycle falls on that phase. Phase 0 is a cycle with o_dac_valid due.
  task reset_on_cadence(tba_cfg cfg);
    longint p;
    longint last;
    longint cut;
    int     n_high;

    cfg.car_en = '{1, 0};
    for (int phase = 0; phase < 4; phase++) begin
      env.sw.stop = 0;
      env.sw.write_config(cfg);
      env.sw.commit();
      env.sw.setup_ring(0, 40'h80_0000_1000 + 40'h10_0000 * phase, 64);
      p = env.ctl.cycle + 400;
      env.plan(cfg, p, p + 60000);
      post_rings(p + 60000, cfg.car_en);
      env.pulse.start(p);

      // let the cadence run, then stop software and the pulses
      env.wait_until(p + 20000 + $urandom_range(3));
      if (env.mon.cyc_q.size() == 0 || env.mon.cyc_q[$] < p) begin
        env.error($sformatf("phase %0d: no DAC valid after the lock at %0d", phase, p));
        continue;
      end
      env.pulse.next_pulse = -1;
      env.sw.stop = 1;
      while (env.bus.busy) @(negedge env.ctl.clk);

      // The reset is driven at the negedge inside the chosen cycle, so the
      // design sees it at the posedge that ends that cycle.
      @(negedge env.ctl.clk);
      last = env.mon.cyc_q[$];
      while (((env.ctl.cycle - last) & 3) != phase) @(negedge env.ctl.clk);
      cut = env.ctl.cycle;
      if (phase == 0 && env.mon.cyc_q[$] != cut - 4)
        env.error($sformatf("phase 0: DAC valid not running before the reset in cycle %0d (last at %0d)", cut,
                            env.mon.cyc_q[$]));
      env.ctl.rst_n <= 1'b0;

      // every reset cycle, the first one included
      n_high = 0;
      for (int k = 0; k < 16; k++) begin
        @(posedge env.ctl.clk);
        if (env.ctl.dac_valid !== 1'b0) begin
          n_high++;
          env.error($sformatf("phase %0d: o_dac_valid %b in reset cycle %0d (cycle %0d)", phase, env.ctl.dac_valid,
                              k, env.ctl.cycle));
        end
      end
      $display("[test] phase %0d: reset from cycle %0d, DAC valid high in %0d of 16 reset cycles", phase, cut,
               n_high);
      env.reset_and_access(4);
      env.sw.stop = 0;
      repeat (8) @(negedge env.ctl.clk);
    end
  endtask
  function bit [11:0] ring_reg(int c, bit [11:0] offset);
    return tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE + offset;
  endfunction

  function bit aborted_word(bit [31:0] st);
    return st[31] && st[30:12] == '0 && st[7:0] == tba_pkg::DSTAT_ABORTED;
  endfunction

  // Counters 0 to 6 against the model, grid late also in IRQ_STATUS
  task check_counts();
    bit [31:0] v[13];
    bit [31:0] irq;
    string     names[7] = '{"missing_desc", "late_desc", "invalid_desc", "grid_late", "bus_err", "late_sym",
                            "pulse_err"};
    env.read_counters(v);
    env.bus.rd(tba_pkg::REG_IRQ_STATUS, irq);
    for (int i = 0; i < 7; i++) $display("[test] counter %s %0d (model %0d)", names[i], v[i], env.model.cnt[i]);
    $display("[test] IRQ_STATUS %h", irq);
    for (int i = 0; i < 7; i++)
      if (v[i] != env.model.cnt[i])
        env.error($sformatf("counter %s is %0d, model says %0d", names[i], v[i], env.model.cnt[i]));
    if (irq[3] != (env.model.cnt[3] != 0))
      env.error($sformatf("IRQ_STATUS %h: grid late bit %b, model counts %0d", irq, irq[3], env.model.cnt[3]));
  endtask

  // RING STOP DURING A GRID BURST
  // Carrier 0 alone, three descriptors, every read 983 cycles. Once the first
  // grid burst of symbol 0 is out, RING_CTRL is written with ctrl: 0 clears
  // the enable, 3 gives an abort with the enable left high. The ring stops
  // before any grid beat of symbol 0 has returned, so the symbol goes out as a
  // zero symbol and the stop counts nothing.
  task stop_in_burst(tba_cfg cfg, bit [31:0] ctrl);
    longint    p;
    longint    u;
    longint    to;
    bit [1:0]  resp;
    bit [31:0] v;
    bit [31:0] st[3];
    tba_desc   d[3];
    tba_sym    first;
    int        n_written;

    cfg.car_en = '{1, 0};
    length = cycles(200000);
    env.ddr.lat_min = 983;
    env.ddr.lat_max = 983;
    env.bus.stall_pct = 0;
    env.sw.write_config(cfg);
    env.sw.commit();
    env.sw.setup_ring(0, 40'h80_0000_1000, 64);
    p = env.ctl.cycle + 1000;
    to = p + length;
    env.plan(cfg, p, to);
    for (int i = 0; i < 3; i++) begin
      d[i] = env.desc_for(env.model.syms[0][i]);
      env.sw.post(d[i]);
    end
    if (env.ctl.cycle > p - 100) env.error("posting ran into the lock");
    env.pulse.start(p);

    // stop with the first grid burst in flight
    while (env.ddr.rq[0].size() == 0 && env.ctl.cycle < p + 20000) @(negedge env.ctl.clk);
    if (env.ddr.rq[0].size() == 0) begin
      env.error("no grid burst within 20,000 cycles of the lock");
      return;
    end
    env.bus.write(ring_reg(0, tba_pkg::RING_CTRL), ctrl, resp, u);
    $display("[test] RING_CTRL = %0d in cycle %0d, %0d grid bursts out, %0d read beats so far", ctrl, u,
             env.ddr.rq[0].size(), env.ddr.n_r_beats);
    env.model.abort_at[0] = u;
    env.model.run_again[0] = longint'(1) << 60;

    // the running ring passes through aborting to idle
    do env.bus.rd(ring_reg(0, tba_pkg::RING_STATUS), v);
    while (v[1:0] != tba_pkg::RING_IDLE && env.ctl.cycle < u + 20000);
    if (v[1:0] != tba_pkg::RING_IDLE) env.error("ring 0 not idle 20,000 cycles after the stop");
    $display("[test] ring 0 idle by cycle %0d", env.ctl.cycle);
    env.bus.rd(tba_pkg::REG_IRQ_STATUS, v);
    if (!v[tba_pkg::IRQ_RING0_IDLE]) env.error($sformatf("IRQ_STATUS %h: RING0_IDLE not set after the stop", v));
    env.wait_until(to);

    // Symbol 0 had its descriptor and no grid when the ring stopped, so it
    // is a zero symbol although the model leaves symbols that close to a stop
    // open.
    env.model.match(env.all_descs(0), 0);
    first = env.model.syms[0][0];
    if (env.model.abort_band(first) != 1) env.error("symbol 0 is not pending at the stop");
    first.why = "ring stop";
    foreach (first.zero_ant[a]) first.zero_ant[a] = 1;
    for (int k = 1; k < env.model.syms[0].size(); k++)
      if (env.model.syms[0][k].tx && env.model.syms[0][k].deadline < to && env.model.syms[0][k].why != "ring abort")
        env.error($sformatf("model: symbol %0d of carrier 0 not zeroed by the stop", k));
    check_counts();

    // Symbol 0's grids were in progress and its four antennas undelivered.
    // Descriptor 1 was fetched; descriptor 2 may still have been on its way.
    for (int i = 0; i < 3; i++) st[i] = env.sw.status_of(d[i]);
    $display("[test] descriptor status words %h %h %h", st[0], st[1], st[2]);
    if (st[0] != {1'b1, 19'd0, 4'hF, 8'(tba_pkg::DSTAT_ABORTED)})
      env.error($sformatf("descriptor 0 status %h, expected aborted with antennas 1111", st[0]));
    if (!aborted_word(st[1])) env.error($sformatf("descriptor 1 status %h, expected aborted", st[1]));
    if (!aborted_word(st[2]) && st[2] != 32'd0)
      env.error($sformatf("descriptor 2 status %h, expected aborted or not written", st[2]));
    n_written = aborted_word(st[2]) ? 3 : 2;
    env.sw.read_head(0);
    if (env.sw.head[0] != n_written)
      env.error($sformatf("ring 0 head %0d with %0d status words written", env.sw.head[0], n_written));

    env.check_regs();
    env.sb.check(p, to);
    env.sb.report();
    if (env.capture_dir != "") env.n_errors += tba_capture::write(env.capture_dir, env.model, env.mon, p, to);
  endtask

  // ABORT PULSE ON AN IDLE RING
  // Carrier 0's ring is set up but not enabled, and descriptors for symbols 0
  // to 5 are posted before the lock. After symbol 3 has been taken, an abort
  // pulse hits the idle ring, then the ring is enabled and rung before symbol
  // 3's descriptor deadline. Symbols 0 to 2 passed their deadlines on the idle
  // ring, their descriptors come back late, and symbols 3 to 5 are served.
  task abort_idle_ring(tba_cfg cfg);
    longint    p;
    longint    to;
    longint    taken;
    longint    at;
    longint    run;
    longint    bell;
    bit [1:0]  resp;
    bit [31:0] v;
    int        n_aw;
    tba_desc   d[6];
    tba_sym    s3;
    bit [11:0] r = ring_reg(0, 12'h000);
    longint unsigned base = 40'h80_0000_1000;

    cfg.car_en = '{1, 0};
    length = cycles(300000);
    env.sw.write_config(cfg);
    env.sw.commit();
    env.sw.ring_base[0] = base;
    env.sw.ring_size[0] = 64;
    env.sw.tail[0] = 0;
    env.sw.head[0] = 0;
    env.bus.wr(r + tba_pkg::RING_BASE_LO, base[31:0]);
    env.bus.wr(r + tba_pkg::RING_BASE_HI, {24'd0, base[39:32]});
    env.bus.wr(r + tba_pkg::RING_SIZE, 64);
    p = env.ctl.cycle + 1000;
    to = p + length;
    env.plan(cfg, p, to);
    for (int i = 0; i < 6; i++) begin
      d[i] = env.desc_for(env.model.syms[0][i]);
      d[i].after_restart = 1;
      env.sw.post(d[i]);
    end
    if (env.ctl.cycle > p - 100) env.error("posting ran into the lock");
    env.pulse.start(p);

    // The model takes the ring as stopped from before the lock, so every
    // symbol whose deadline comes before the enable is zero without an event.
    env.model.abort_at[0] = p - 1000;
    s3 = env.model.syms[0][3];
    taken = s3.start - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD;
    env.wait_until(taken + 2000);
    env.bus.rd(r + tba_pkg::RING_STATUS, v);
    if (v[1:0] != tba_pkg::RING_IDLE) env.error($sformatf("ring 0 state %0d before the abort, expected idle", v[1:0]));
    n_aw = env.ddr.n_aw;
    env.bus.write(r + tba_pkg::RING_CTRL, 32'h2, resp, at);
    repeat (200) @(negedge env.ctl.clk);
    env.bus.rd(r + tba_pkg::RING_STATUS, v);
    if (v[1:0] != tba_pkg::RING_IDLE) env.error($sformatf("ring 0 state %0d after the abort pulse on the idle ring", v[1:0]));
    env.bus.rd(tba_pkg::REG_IRQ_STATUS, v);
    if (v[tba_pkg::IRQ_RING0_IDLE]) env.error($sformatf("IRQ_STATUS %h: RING0_IDLE set by an abort of the idle ring", v));
    if (env.ddr.n_aw != n_aw) env.error($sformatf("%0d status writes after the abort of the idle ring", env.ddr.n_aw - n_aw));

    env.bus.write(r + tba_pkg::RING_CTRL, 32'h1, resp, run);
    env.bus.write(r + tba_pkg::RING_TAIL, env.sw.tail[0], resp, bell);
    env.model.run_again[0] = run;
    $display("[test] symbol 3 taken in cycle %0d, abort pulse in %0d, enable in %0d, doorbell in %0d, deadline %0d",
             taken, at, run, bell, s3.deadline);
    if (bell > s3.deadline - 1000) env.error("the doorbell came too close to symbol 3's deadline");
    if (env.model.syms[0][2].deadline >= at) env.error("symbol 2's deadline is not before the abort");
    env.wait_until(to);
    env.finish(p, to);

    // symbols 0 to 2 zero with late descriptors, 3 to 5 served in full
    for (int i = 0; i < 6; i++) begin
      tba_sym    s = env.model.syms[0][i];
      bit [31:0] st = env.sw.status_of(d[i]);
      $display("[test] symbol %0d: %s, descriptor status %h", i, s.desc != null ? "served" : s.why, st);
      if (i >= 3 && (s.desc != d[i] || d[i].exp_code != tba_pkg::DSTAT_DONE))
        env.error($sformatf("model: symbol %0d not served by its descriptor", i));
      if (i < 3 && (s.desc != null || d[i].exp_code != tba_pkg::DSTAT_LATE))
        env.error($sformatf("model: symbol %0d served or its descriptor not late", i));
      if (i >= 3 && st != {1'b1, 23'd0, 8'(tba_pkg::DSTAT_DONE)})
        env.error($sformatf("descriptor %0d status %h, expected done", i, st));
      if (i < 3 && !(st[31] && st[30:12] == '0 && st[7:0] == tba_pkg::DSTAT_LATE))
        env.error($sformatf("descriptor %0d status %h, expected late", i, st));
    end
    env.bus.rd(tba_pkg::REG_IRQ_STATUS, v);
    $display("[test] IRQ_STATUS %h", v);
    if (v[3]) env.error($sformatf("IRQ_STATUS %h: grid late set", v));
  endtask
endclass
