class tba_rx_env;
  localparam int RESET_CYCLES = 16;

  virtual tba_ctl_if  ctl;
  virtual tba_adc_if  adc_vif;
  tba_rx_case         tcase;
  tba_axil_driver     bus;
  tba_pulse_model     pulse;
  tba_rx_adc_driver   adc;
  tba_rx_ddr_model    ddr;
  tba_rx_model        model;
  tba_rx_sw_model     sw;
  tba_rx_coverage     cov;
  tba_rx_scoreboard   sb;
  string              dir;
  longint             t0 = -1;   // clock cycle of case cycle 0
  int                 n_errors;
  bit                 setup_done;
  bit [31:0]          counters[11];
  longint             irq_cleared_at;
  longint             cleared_at;        // counters last cleared by software
  bit                 need_busy_relock;  // the test is void unless writes are in flight at the relock
  bit                 need_busy_reset;
  int                 reset_writes_open = -1;
  int                 relock_writes_open = -1;
  int                 relock_slots_open = -1;
  bit [31:0]          pool_status;

  function new(virtual tba_ctl_if ctl, virtual tba_axil_if axil, virtual tba_axi_if axi, virtual tba_adc_if adc_vif);
    string state;
    this.ctl = ctl;
    this.adc_vif = adc_vif;
    tcase = new();
    bus = new(axil, ctl);
    pulse = new(ctl);
    adc = new(adc_vif, ctl);
    ddr = new(axi, ctl);
    model = new();
    sw = new(bus, ddr, model, ctl);
    // coverage takes no random numbers from the stimulus
    state = process::self().get_randstate();
    cov = new();
    process::self().set_randstate(state);
    sb = new(model, ddr, sw, cov);
    if (!$value$plusargs("capture_dir=%s", dir)) dir = "";
  endfunction

  function void error(string msg);
    n_errors++;
    $error("[env] cycle %0d: %s", now(), msg);
  endfunction

  // A run line setting that a test relies on, as +key=want
  function bit need(string run, string key, int want);
    int v;
    if (!$value$plusargs({key, "=%d"}, v)) begin
      error($sformatf("%s needs +%s=%0d", run, key, want));
      return 0;
    end
    if (v != want) begin
      error($sformatf("%s needs +%s=%0d, the run line gives %0d", run, key, want, v));
      return 0;
    end
    return 1;
  endfunction

  function longint now();
    return (t0 < 0) ? -1 : ctl.cycle - t0;
  endfunction

  task wait_case(longint c);
    while (ctl.cycle < t0 + c) @(negedge ctl.clk);
  endtask

  function bit load();
    if (dir == "") begin
      error("no +capture_dir, so no case to run");
      return 0;
    end
    if (!tcase.load(dir)) begin
      n_errors += tcase.n_errors;
      return 0;
    end
    return 1;
  endfunction

  // START: reset, then every driver and the register sections
  task start();
    ctl.rst_n <= 1'b0;
    ctl.frame_pulse <= 1'b0;
    bus.idle();
    adc_vif.valid <= 1'b0;
    adc_vif.iq <= '0;
    fork
      ddr.run();
      pulse.run();
    join_none
    repeat (RESET_CYCLES) @(negedge ctl.clk);
    t0 = ctl.cycle;
    sw.t0 = t0;
    sb.t0 = t0;
    model.adc_phase = int'(tcase.adc_first % 4);
    model.run_end = tcase.run_cycles;
    plan_pulses();
    release_and_read();
    fork
      adc.run(tcase, t0);
      sw.run();
      write_sections();
      resets();
      trace_counters();
    join_none
  endtask

  // The case's pulses, and after each locking pulse one every frame until the
  // next lock; +drop_pulse leaves out the first of those
  task plan_pulses();
    longint locks[$] = tcase.gen_lock_pulse;
    bit     drop = $test$plusargs("drop_pulse");
    if (locks.size() == 0) locks.push_back(tcase.pulses[0]);
    foreach (tcase.pulses[i]) pulse.add(t0 + tcase.pulses[i]);
    foreach (locks[i]) begin
      longint next_lock = (i + 1 < locks.size()) ? locks[i+1] : tcase.run_cycles + 1000;
      for (longint q = locks[i] + tba_pkg::FRAME_CYC; q < next_lock; q += tba_pkg::FRAME_CYC) begin
        if (drop) begin
          $display("[env] frame pulse of cycle %0d left out", q);
          drop = 0;
          continue;
        end
        pulse.add(t0 + q);
      end
    end
  endtask

  // +trace_counters=N reads every counter each N cycles and shows the changes
  task trace_counters();
    int        every;
    bit [31:0] was[11];
    if (!$value$plusargs("trace_counters=%d", every)) return;
    forever begin
      repeat (every) @(negedge ctl.clk);
      if (ctl.rst_n !== 1'b1) continue;
      for (int i = 0; i < 11; i++) begin
        bit [31:0] v;
        sw.read(tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * i), v);
        if (v != was[i]) $display("[env] cycle %0d: counter %0d is %0d", now(), i, v);
        was[i] = v;
      end
    end
  endtask

  // Reset released with a read of RX_REG_ID offered in the first cycle after it
  task release_and_read();
    bit [31:0] id;
    longint    start;
    bit        ar_done;
    ctl.rst_n <= 1'b1;
    bus.vif.arvalid <= 1'b1;
    bus.vif.araddr <= tba_rx_pkg::RX_REG_ID;
    bus.vif.rready <= 1'b1;
    start = ctl.cycle;
    forever begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > 100) begin
        error("RX_REG_ID read in the first cycle after reset not answered in 100 cycles");
        break;
      end
      if (bus.vif.rvalid && bus.vif.rready) begin
        id = bus.vif.rdata;
        break;
      end
      ar_done = bus.vif.arvalid && bus.vif.arready;
      @(negedge ctl.clk);
      if (ar_done) bus.vif.arvalid <= 1'b0;
    end
    @(negedge ctl.clk);
    bus.idle();
    if (id != tba_rx_pkg::RX_BLOCK_ID) error($sformatf("RX_REG_ID read in the first cycle after reset gave %h", id));
    else $display("[env] cycle %0d: RX_REG_ID read in the first cycle after reset: %h", now(), id);
  endtask

  // RESETS OF THE CASE
  task resets();
    foreach (tcase.reset_at[i]) begin
      longint at = tcase.reset_at[i];
      int     len = tcase.reset_len[i];
      wait_case(at - 200);
      bus.lock();
      wait_case(at);
      ctl.rst_n <= 1'b0;
      $display("[env] cycle %0d: reset for %0d cycles, %0d writes in flight", now(), len, ddr.writes_open);
      reset_writes_open = ddr.writes_open;
      sw.on_reset(now());
      model.reset_at.push_back(now());
      repeat (len) @(negedge ctl.clk);
      model.reset_end.push_back(now());
      bus.busy = 0;
      bus.lock();
      release_and_read();
      bus.busy = 0;
      repeat (8) @(negedge ctl.clk);
      clear_counters();
    end
  endtask

  // REGISTER SECTIONS
  task write_sections();
    int saved = bus.stall_pct;
    bus.stall_pct = 0;
    foreach (tcase.regs[i]) begin
      tba_rx_reg_write w = tcase.regs[i];
      if (w.at >= 0 && (i == 0 || tcase.regs[i-1].at != w.at)) begin
        if (!setup_done) begin
          clear_counters();
          setup_done = 1;
          bus.stall_pct = saved;
          if (tcase.pulses.size() > 0 && now() >= tcase.pulses[0])
            error($sformatf("setup writes ended in cycle %0d, after the first pulse", now()));
        end
        // a reset just before a section holds the bus for its own accesses
        if (now() > w.at + 2000) error($sformatf("register section of cycle %0d started in cycle %0d", w.at, now()));
        wait_case(w.at);
      end
      if (w.addr == tba_rx_pkg::RX_REG_CTRL && w.data[1]) begin
        relock_writes_open = ddr.writes_open;
        relock_slots_open = ddr.open.num();
        $display("[env] cycle %0d: relock with %0d writes in flight and %0d slots being written", now(),
                 relock_writes_open, relock_slots_open);
      end
      sw.write(w.addr, w.data);
      if (w.addr == tba_rx_pkg::RX_REG_CTRL && w.data[1]) begin
        fork
          drain_flush();
        join_none
      end
    end
    if (!setup_done) begin
      clear_counters();
      bus.stall_pct = saved;
    end
    setup_done = 1;
  endtask

  // Software clears the counters before the lock. Whether a missing valid
  // counts before the first valid has set the word phase is left open, so a
  // cadence count there is only reported.
  task clear_counters();
    bit [31:0] v;
    for (int i = 0; i < 11; i++) begin
      sw.read(tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * i), v);
      if (v != 0 && i == 1) $display("[env] cycle %0d: cadence counter %0d before the lock, cleared", now(), v);
      else if (v != 0) error($sformatf("counter %0d is %0d before the lock", i, v));
      sw.write(tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * i), 32'd1);
    end
    sw.write(tba_rx_pkg::RX_REG_IRQ_STATUS, 32'hFFFF);
    sw.write(tba_rx_pkg::RX_REG_IRQ_ENABLE, sw.use_irq ? sw.IRQ_SF_DONE : 32'hFFFF);
    irq_cleared_at = now();
    cleared_at = now();
  endtask

  // INTERRUPTS
  // Status bits against the counters (read before), the published slots, the
  // commits and the locks since the status was last cleared, and o_irq.
  task check_irq();
    bit [31:0] st;
    bit [31:0] en;
    bit        want;
    sw.read(tba_rx_pkg::RX_REG_IRQ_STATUS, st);
    sw.read(tba_rx_pkg::RX_REG_IRQ_ENABLE, en);
    $display("[env] IRQ_STATUS %h IRQ_ENABLE %h", st, en);
    for (int e = 0; e < 11; e++) begin
      if (counters[e] != 0 && !st[e]) error($sformatf("counter %0d is %0d, its interrupt bit is clear", e, counters[e]));
      if (st[e] && counters[e] == 0 && e inside {0, 6, 7, 8, 9, 10})
        error($sformatf("interrupt bit %0d set with its counter at 0", e));
    end
    for (int c = 0; c < 2; c++) begin
      want = 0;
      foreach (model.syms[i])
        if (model.syms[i].car == c && model.syms[i].last_of_sf && model.syms[i].outcome == "slot" &&
            model.syms[i].trace.closed_at - t0 >= irq_cleared_at)
          want = 1;
      if (sw.use_irq) begin
        if (want && sw.sf_done_seen[c] == 0)
          error($sformatf("carrier %0d published the last symbol of a subframe, software never saw SF_DONE", c));
      end else if (st[tba_rx_pkg::RX_IRQ_SF_DONE0+c] != want)
        error($sformatf("SF_DONE%0d is %0d, expected %0d", c, st[tba_rx_pkg::RX_IRQ_SF_DONE0+c], want));
    end
    want = 0;
    foreach (model.commits[i]) if (model.commits[i] >= irq_cleared_at) want = 1;
    if (st[tba_rx_pkg::RX_IRQ_COMMIT] != want)
      error($sformatf("COMMIT interrupt bit is %0d, expected %0d", st[tba_rx_pkg::RX_IRQ_COMMIT], want));
    want = 0;
    foreach (model.locks[i]) if (model.locks[i].pulse >= irq_cleared_at) want = 1;
    if (st[tba_rx_pkg::RX_IRQ_LOCKED] != want)
      error($sformatf("LOCKED interrupt bit is %0d, expected %0d", st[tba_rx_pkg::RX_IRQ_LOCKED], want));
    want = 0;
    foreach (model.syms[i])
      if (model.syms[i].prach && model.syms[i].outcome == "slot" && model.syms[i].trace.closed_at - t0 >= irq_cleared_at)
        want = 1;
    if (st[tba_rx_pkg::RX_IRQ_PRACH] != want)
      error($sformatf("PRACH interrupt bit is %0d, expected %0d", st[tba_rx_pkg::RX_IRQ_PRACH], want));
    if (st[31:16] != 0) error($sformatf("IRQ_STATUS %h has bits above 15", st));
    repeat (4) @(negedge ctl.clk);
    if ((st & en) != 0 && ctl.irq !== 1'b1) error($sformatf("o_irq low with IRQ_STATUS %h and IRQ_ENABLE %h", st, en));
  endtask

  // After a relock, the slots left without a header once the flush and the
  // writes in flight are over were cut by it
  task drain_flush();
    bit [31:0] st;
    longint    from = now();
    do begin
      repeat (200) @(negedge ctl.clk);
      sw.read(tba_rx_pkg::RX_REG_STATUS, st);
    end while (st[2] && now() < from + 200000);
    if (st[2]) error("STATUS flush busy still high 200,000 cycles after the relock");
    while (ddr.writes_open > 0 || ddr.awq.size() > 0) @(negedge ctl.clk);
    $display("[env] cycle %0d: flush over, %0d slots without a header", now(), ddr.open.num());
    ddr.abandon_open();
  endtask

  // END OF RUN
  task read_counters();
    for (int i = 0; i < 11; i++) sw.read(tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * i), counters[i]);
  endtask

  function int own_cadence_count();
    int n = 0;
    foreach (tcase.skip[k]) if (locked_at(tcase.adc_first + 4 * longint'(k))) n++;
    foreach (tcase.extra_line[i])
      if (locked_at(tcase.adc_first + 4 * longint'(tcase.extra_line[i]) + tcase.extra_delay[i])) n++;
    return n;
  endfunction

  function bit locked_at(longint c);
    foreach (model.locks[i])
      if (c > model.locks[i].pulse && c < model.locks[i].end_at && c >= cleared_at) return 1;
    return 0;
  endfunction

  // high_least >= 0 asks for a pool high-water mark in [high_least, high_most]
  task finish(string test, int high_least = -1, int high_most = -1);
    string  extra[$];
    string  names[11] = '{"pulse_err", "cadence", "sat_ddc", "sat_prach", "sat_fft", "sat_pack", "overrun",
                          "ring_full", "slot_size", "bus_err", "prach_skip"};
    int     wanted[11];
    int     wanted_extra[11];
    bit     known[11];
    longint since = 0;
    int     n;
    int     n_refused;
    bit [31:0] v;

    sw.read(tba_rx_pkg::RX_REG_POOL_STATUS, pool_status);
    sw.stop_polling = 1;
    bus.lock();
    bus.busy = 0;
    sw.poll(1);
    sw.dump_unread();
    // slots published after the last read are left out of every check
    ddr.closed_limit = ddr.closed.size();
    ddr.report_open();
    read_counters();

    foreach (pulse.sent[i]) model.pulses.push_back(pulse.sent[i] - t0);
    model.build();
    compare_generator();
    sb.resolve_all();

    // COUNTERS
    // Each is predicted from the events after software last cleared it.
    foreach (model.reset_at[i]) since = model.reset_at[i];
    foreach (ddr.all_bursts[i])
      if (ddr.all_bursts[i].resp != 2'b00 && ddr.all_bursts[i].b_at >= 0 && ddr.all_bursts[i].b_at - t0 >= cleared_at)
        wanted[9]++;
    foreach (model.pulse_err_at[i]) if (model.pulse_err_at[i] >= cleared_at) wanted[0]++;
    foreach (model.prach_skip_at[i]) if (model.prach_skip_at[i] >= cleared_at) wanted[10]++;
    foreach (model.prach_undecided_at[i]) if (model.prach_undecided_at[i] >= cleared_at) wanted_extra[10]++;
    wanted[1] = own_cadence_count();
    if (tcase.gen_expect.exists("cadence") && tcase.gen_expect["cadence"] != wanted[1])
      error($sformatf("cadence errors: the generator expects %0d, the testbench %0d", tcase.gen_expect["cadence"],
                      wanted[1]));
    foreach (model.syms[i]) begin
      tba_rx_sym s = model.syms[i];
      if (s.last_cycle < cleared_at) continue;
      // a drop that a refusal may explain instead leaves its counter open by one
      if (s.outcome == "ring_full") begin
        if (s.maybe == "refused") wanted_extra[7]++;
        else wanted[7]++;
      end
      if (s.outcome == "slot_size") begin
        if (s.maybe == "refused") wanted_extra[8]++;
        else wanted[8]++;
      end
      if (s.maybe == "ring_full") wanted_extra[7]++;
      if (s.maybe == "slot_size") wanted_extra[8]++;
      // OVERRUNS: lost antennas of every slot written, four per refused
      // record, and up to four for a symbol dropped otherwise in the stall
      if (s.trace != null) for (int a = 0; a < 4; a++) wanted[6] += s.trace.hdr[2][8*a];
      if (s.outcome == "refused") begin
        wanted[6] += 4;
        n_refused++;
      end
      if (sb.overruns_unseen(s)) wanted_extra[6] += 4;
    end
    if (n_refused > 0) $display("[env] %0d records refused, %0d overruns expected for them", n_refused, 4 * n_refused);
    foreach (known[i]) known[i] = 1;
    foreach (wanted[i]) if (i >= 2 && i <= 5) known[i] = 0;
    for (int i = 0; i < 11; i++) begin
      string range = known[i] ? $sformatf(" (expected %0d)", wanted[i]) : "";
      if (known[i] && wanted_extra[i] > 0)
        range = $sformatf(" (expected %0d to %0d)", wanted[i], wanted[i] + wanted_extra[i]);
      $display("[env] counter %s %0d%s", names[i], counters[i], range);
      if (known[i] && (counters[i] < wanted[i] || counters[i] > wanted[i] + wanted_extra[i]))
        error($sformatf("counter %s is %0d, expected%s", names[i], counters[i], range));
    end
    // a saturated status needs a saturation counted by the FFT or the packer
    n = 0;
    foreach (model.syms[i])
      if (model.syms[i].trace != null && model.syms[i].last_cycle >= cleared_at)
        for (int a = 0; a < 4; a++) n += model.syms[i].trace.hdr[2][8*a+1];
    if (n > 0 && counters[4] == 0 && counters[5] == 0)
      error($sformatf("%0d antenna blocks have the saturated status, the FFT and packer saturation counters are 0", n));
    check_irq();
    $display("[env] POOL_STATUS %h: %0d pages free, fewest free %0d", pool_status, pool_status[7:0], pool_status[23:16]);
    if (pool_status[23:16] > pool_status[7:0] || pool_status[7:0] > tba_rx_pkg::RX_N_PAGE)
      error($sformatf("POOL_STATUS %h: free pages above %0d or below the fewest", pool_status, tba_rx_pkg::RX_N_PAGE));
    if (high_least >= 0) begin
      int high = tba_rx_pkg::RX_N_PAGE - pool_status[23:16];
      $display("[env] pool high-water mark %0d pages of %0d, expected %0d to %0d", high, tba_rx_pkg::RX_N_PAGE,
               high_least, high_most);
      if (high < high_least || high > high_most)
        error($sformatf("pool high-water mark %0d pages, expected %0d to %0d", high, high_least, high_most));
    end
    if (cov != null) cov.cg_rx_counters.sample(counters[1], counters[6], counters[7], counters[8], counters[9], counters[0]);

    // RING REGISTERS
    for (int r = 0; r < 4; r++) begin
      int seq = 0;
      int late_slots = 0;
      int prod_was;
      if (!sw.started[r] && !sw.in_error[r]) continue;
      foreach (model.syms[i])
        if (model.syms[i].ring() == r && model.syms[i].outcome == "slot" && model.syms[i].first_cycle >= since) seq++;
      // the block goes on publishing while these are read
      sw.read(12'h100 + 12'(64 * r) + tba_rx_pkg::RXR_SEQ, v);
      for (int k = ddr.closed_limit; k < ddr.closed.size(); k++)
        if (ddr.closed[k].ring == r && ddr.closed[k].header.resp == 2'b00) late_slots++;
      if (v < 32'(seq) || v > 32'(seq + late_slots))
        error($sformatf("ring %0d: RXR_SEQ %0d, %0d slots published since reset (and %0d after the last read)", r, v,
                        seq, late_slots));
      prod_was = ddr.prod[r];
      sw.read(12'h100 + 12'(64 * r) + tba_rx_pkg::RXR_PROD, v);
      if (v[9:0] != prod_was && v[9:0] != ddr.prod[r])
        error($sformatf("ring %0d: RXR_PROD %0d, %0d by the header responses", r, v, ddr.prod[r]));
    end

    if (need_busy_relock && relock_writes_open <= 0 && relock_slots_open <= 0)
      error("no slot was being written at the relock, so the run does not test a flush of writes");
    if (need_busy_reset && reset_writes_open <= 0)
      error("no write was in flight at the reset, so the run does not test a reset of the write channel");

    // SLOT FILE
    foreach (sb.drop_lines[i]) extra.push_back(sb.drop_lines[i]);
    for (int i = 0; i < 11; i++)
      if (known[i] && wanted_extra[i] == 0) extra.push_back($sformatf("EXPECT %0d %0d", i, wanted[i]));
      else if (known[i]) extra.push_back($sformatf("EXPECT %0d %0d %0d", i, wanted[i], wanted[i] + wanted_extra[i]));
    for (int i = 0; i < 11; i++) extra.push_back($sformatf("CNT %0d %h", i, counters[i]));
    extra.push_back($sformatf("END %0d", now()));
    n = sw.write_slots({dir, "/slots.txt"}, extra);
    $display("[env] %0d slots written to slots.txt", n);
    summary(test);
  endtask

  // The generator's symbol list against ours
  function void compare_generator();
    int n = 0;
    if (tcase.gen_syms.size() == 0) return;
    if (tcase.gen_syms.size() != model.syms.size())
      error($sformatf("the generator lists %0d symbols, the testbench predicts %0d", tcase.gen_syms.size(),
                      model.syms.size()));
    foreach (tcase.gen_syms[i]) begin
      tba_rx_case_sym g = tcase.gen_syms[i];
      bit found = 0;
      foreach (model.syms[k]) begin
        tba_rx_sym s = model.syms[k];
        if (s.lock == g.lock && s.car == g.car && s.prach == g.prach && s.frame == g.frame &&
            s.subframe == g.subframe && s.symbol == g.symbol) begin
          found = 1;
          if (s.sfn != g.sfn || (!s.prach && (s.cp_ext != g.cp_ext || s.n_rb != g.n_rb || s.comp != g.comp)) ||
              (s.prach && s.format != g.format) || s.first_cycle != g.first_cycle || s.last_cycle != g.last_cycle ||
              (s.required != g.required && model.lat_max == tcase.latency_margin && model.stall_delay(s) == 0)) begin
            if (n++ < 10)
              error($sformatf("%s: generator has sfn %0d ext %0d rb %0d comp %0d cycles %0d-%0d required %0d, testbench sfn %0d ext %0d rb %0d comp %0d cycles %0d-%0d required %0d",
                              s.tag(), g.sfn, g.cp_ext, g.n_rb, g.comp, g.first_cycle, g.last_cycle, g.required, s.sfn,
                              s.cp_ext, s.n_rb, s.comp, s.first_cycle, s.last_cycle, s.required));
          end
        end
      end
      if (!found && n++ < 10)
        error($sformatf("generator %s lock %0d car %0d frame %0d sf %0d sym %0d not predicted",
                        g.prach ? "PRACH repetition" : "symbol", g.lock, g.car, g.frame, g.subframe, g.symbol));
    end
  endfunction

  function void summary(string test);
    int total = n_errors + tcase.n_errors + ddr.n_errors + sw.n_errors + sb.n_errors + bus.n_errors;
    $display("[env] DDR: %0d bursts (%0d data, %0d headers), %0d beats, %0d error responses, at most %0d in flight",
             ddr.n_aw, ddr.n_data, ddr.n_hdr, ddr.n_beats, ddr.n_err_resp, ddr.max_open);
    $display("[env] ADC: %0d valids, %0d withheld, %0d extra; software: %0d polls, %0d woken by the interrupt, %0d slots read",
             adc.n_valid, adc.n_skipped, adc.n_extra, sw.n_polls, sw.n_irq_wakes, sw.dumps.size());
    if (total == 0) $display("RESULT: PASS %s", test);
    else $error("RESULT: FAIL %s with %0d errors", test, total);
  endfunction
endclass
