class tba_env;
  virtual tba_ctl_if  ctl;
  tba_ddr_model       ddr;
  tba_axil_driver     bus;
  tba_pulse_model     pulse;
  tba_dac_monitor     mon;
  tba_sw_model        sw;
  tba_ref_model       model;
  tba_scoreboard      sb;
  string              capture_dir;
  int                 n_errors;
  int                 ant_mode[4] = '{0, 0, 0, 0};
  bit                 full_range = 1;  // descriptors cover the carrier's whole RB range
  bit                 end_at_middle;   // RB ranges end at RB N / 2, which spans DC for odd N
  int                 n_valid_in_reset;
  tba_coverage        cov;
  bit [31:0]          block_id = tba_pkg::BLOCK_ID;  // ID of the build under test

  function new(virtual tba_ctl_if ctl, virtual tba_axil_if axil, virtual tba_axi_if axi);
    this.ctl = ctl;
    ddr = new(axi, ctl);
    bus = new(axil, ctl);
    pulse = new(ctl);
    mon = new(ctl);
    sw = new(bus, ddr, ctl);
    model = new();
    sb = new(model, mon);
    new_coverage();
    if (!$value$plusargs("capture_dir=%s", capture_dir)) capture_dir = "";
  endfunction

  function void error(string msg);
    n_errors++;
    $error("[env] cycle %0d: %s", ctl.cycle, msg);
  endfunction

  task start();
    ctl.rst_n <= 1'b0;
    bus.idle();
    fork
      ddr.run();
      pulse.run();
      mon.run();
      watch_reset();
    join_none
    start_coverage();
  endtask

  // COVERAGE
  // Coverage takes no part in the stimulus, so it is created and started with
  // the random state put back as it was. A seed then gives the same run with
  // or without it.
  function void new_coverage();
    string state = process::self().get_randstate();
    cov = new();
    sb.cov = cov;
    process::self().set_randstate(state);
  endfunction

  function void start_coverage();
    string state = process::self().get_randstate();
    fork
      cov.watch_frames(model, ctl);
    join_none
    process::self().set_randstate(state);
  endfunction

  // no DAC valid during reset and none before the block locks again
  task watch_reset();
    int in_reset = 0;
    forever begin
      @(posedge ctl.clk);
      in_reset = (ctl.rst_n !== 1'b1) ? in_reset + 1 : 0;
      if (in_reset > 1 && ctl.dac_valid !== 1'b0) n_valid_in_reset++;
    end
  endtask

  task reset(int cycles = 16);
    @(negedge ctl.clk);
    ctl.rst_n <= 1'b0;
    repeat (cycles) @(negedge ctl.clk);
    ctl.rst_n <= 1'b1;
  endtask

  // Reset, then a read of REG_ID issued in the first cycle after reset
  task reset_and_access(int cycles = 16);
    bit [31:0] id;
    bit        ar_done;
    longint    start;
    bus.lock();
    @(negedge ctl.clk);
    ctl.rst_n <= 1'b0;
    repeat (cycles) @(negedge ctl.clk);
    ctl.rst_n <= 1'b1;
    bus.vif.arvalid <= 1'b1;
    bus.vif.araddr <= tba_pkg::REG_ID;
    bus.vif.rready <= 1'b1;
    start = ctl.cycle;
    forever begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > bus.timeout)
        $fatal(1, "[env] REG_ID read after reset not answered (arready %b rvalid %b)", bus.vif.arready,
               bus.vif.rvalid);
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
    bus.busy = 0;
    if (id != block_id) error($sformatf("REG_ID read in the first cycle after reset gave %h", id));
    else $display("[env] REG_ID read in the first cycle after reset: %h", id);
  endtask

  // Writes the next frame bank and commits it early in frame 0, then checks
  // that the commit was taken at the first frame boundary
  task commit_next(tba_cfg next);
    bit [31:0] v;
    wait_until(model.frame_start(0) + 20000);
    sw.write_bank(next);
    sw.commit();
    wait_until(model.frame_start(1) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD + 100);
    bus.rd(tba_pkg::REG_STATUS, v);
    if (v[1]) error("commit still pending after the frame boundary");
  endtask

  task wait_until(longint cycle);
    while (ctl.cycle < cycle) @(negedge ctl.clk);
  endtask

  // Builds the model for a lock at cycle p and posts every descriptor up to the horizon
  task plan(tba_cfg cfg, longint p, longint horizon, tba_cfg later = null);
    model.banks.delete();
    model.banks.push_back(cfg);
    if (later != null) model.banks.push_back(later);
    model.p = p;
    model.build(horizon);
    if (watchdog_at < horizon + 300000) watchdog_at = horizon + 300000;
  endtask

  function tba_desc desc_for(tba_sym s);
    int first = 0;
    int count = s.n_rb;
    if (end_at_middle) begin
      count = s.n_rb / 2 + 1 - $urandom_range(s.n_rb / 2);
      first = s.n_rb / 2 + 1 - count;
    end else if (!full_range) begin
      count = $urandom_range(s.n_rb, 1);
      first = $urandom_range(s.n_rb - count, 0);
    end
    return sw.make_desc(s, first, count, ant_mode);
  endfunction

  // Posts descriptors of carrier c in ring order; hold marks symbols whose
  // doorbell the test rings itself
  task post_all(int c, longint horizon);
    for (int i = 0; i < model.syms[c].size(); i++) begin
      tba_sym s = model.syms[c][i];
      if (sw.stop) return;
      if (!s.tx || s.start >= horizon) continue;
      sw.post(desc_for(s));
    end
  endtask

  task read_counters(output bit [31:0] v[13]);
    for (int i = 0; i < 13; i++) bus.rd(tba_pkg::REG_CNT_BASE + 12'(4 * i), v[i]);
  endtask

  // Counters, descriptor status, DAC samples and capture for one epoch
  task finish(longint from, longint to, bit check_counters = 1, int cnt_offset[13] = '{default: 0},
              bit samples_kept = 1);
    bit [31:0] v[13];
    string names[13] = '{"missing_desc", "late_desc", "invalid_desc", "grid_late", "bus_err",
                         "late_sym", "pulse_err", "cfr_skip", "sat_fft", "sat_duc", "sat_mix",
                         "sat_cfr", "sat_dac"};
    for (int c = 0; c < 2; c++) model.match(all_descs(c), c);
    read_counters(v);
    for (int i = 0; i < 13; i++) begin
      int exp = model.cnt[i] + cnt_offset[i];
      $display("[env] counter %s %0d (model %0d)", names[i], v[i], i <= 6 ? exp : -1);
      if (check_counters && i <= 6 && v[i] != exp)
        error($sformatf("counter %s is %0d, model says %0d", names[i], v[i], exp));
    end
    cov.cg_cfr_skip.sample(v[7]);
    check_status(to);
    check_regs();
    if (samples_kept) sb.check(from, to, from <= model.frame_start(0));
    sb.report();
    if (samples_kept && capture_dir != "") n_errors += tba_capture::write(capture_dir, model, mon, from, to);
  endtask

  task check_regs();
    bit [31:0] v;
    bus.rd(tba_pkg::REG_ID, v);
    if (v != block_id) error($sformatf("REG_ID %h", v));
    bus.rd(tba_pkg::REG_STATUS, v);
    if (v[1:0] != 2'b01) error($sformatf("REG_STATUS %h, expected locked and no commit pending", v));
  endtask

  // Descriptors the model matches; after a ring abort the ring's earlier ones count too
  function tba_desc_q all_descs(int c);
    tba_desc_q q;
    if (model.abort_at[c] >= 0) foreach (sw.old_descs[c][i]) q.push_back(sw.old_descs[c][i]);
    foreach (sw.descs[c][i]) q.push_back(sw.descs[c][i]);
    return q;
  endfunction

  task check_status(longint to);
    int n = 0;
    for (int c = 0; c < 2; c++) begin
      tba_desc_q q = all_descs(c);
      for (int i = 0; i < q.size(); i++) begin
        tba_desc   d = q[i];
        bit [31:0] st = sw.status_of(d);
        tba_sym    s = model.find(d);
        bit        settled;
        if (!d.used || d.exp_code == 0) continue;
        settled = (d.exp_code == tba_pkg::DSTAT_DONE) ?
                  (s.start - tba_pkg::L_OUT - tba_pkg::GRID_LEAD + 4000 < to) :
                  (d.visible + 20000 < to);
        if (!settled) continue;
        n++;
        if (s != null) cov.cg_descriptor.sample(d, s);
        if (d.wr_err) begin
          if (st != 32'd0) error($sformatf("descriptor car %0d ring %0d: status %h although its write failed", c, d.ring_idx, st));
          continue;
        end
        if (st[7:0] != d.exp_code[7:0] || st[31] != 1'b1 || st[30:12] != '0 ||
            ((d.exp_code == tba_pkg::DSTAT_DONE || d.exp_code == tba_pkg::DSTAT_BUS_ERR ||
              d.exp_code == tba_pkg::DSTAT_GRID_LATE) && st[11:8] != d.exp_ants))
          error($sformatf("descriptor car %0d ring %0d (sfn %0d sf %0d sym %0d): status %h, expected code %0d antennas %b",
                          c, d.ring_idx, d.sfn, d.sf, d.sym, st, d.exp_code, d.exp_ants));
      end
    end
    $display("[env] descriptor status words checked: %0d", n);
  endtask

  // Checks [from, to) while the run goes on, in windows that overlap by more
  // than the longest symbol, and drops the samples and grids already checked.
  // The counters the model keeps are left as they were.
  task check_on_the_fly(longint from, longint to, longint window = 1_000_000);
    localparam longint OVERLAP = 50_000;
    longint lo = from;
    int     saved[13];
    longint end_of_model = model.horizon;
    while (lo < to) begin
      longint hi = (lo + window < to) ? lo + window : to;
      wait_until(hi + 16);
      saved = model.cnt;
      model.horizon = (hi + 200_000 < end_of_model) ? hi + 200_000 : end_of_model;
      for (int c = 0; c < 2; c++) model.match(all_descs(c), c);
      model.cnt = saved;
      model.horizon = end_of_model;
      sb.check(lo, hi, lo == from);
      if (hi >= to) break;
      lo = hi - OVERLAP;
      while (mon.cyc_q.size() > 0 && mon.cyc_q[0] < lo) begin
        void'(mon.cyc_q.pop_front());
        void'(mon.iq_q.pop_front());
      end
      for (int c = 0; c < 2; c++)
        foreach (model.syms[c][i]) begin
          tba_sym s = model.syms[c][i];
          if (s.start + 16 * 2560 + 4 * 63 >= lo) break;
          if (s.desc != null) s.desc.grids.delete();
        end
      $display("[env] cycle %0d: checked up to %0d, %0d errors so far", ctl.cycle, hi, sb.n_errors);
    end
  endtask

  // Checks from the lock to end_cycle while the run goes on, like
  // check_on_the_fly, and hands every piece to the stream checker that the
  // runner starts next to the simulation (@stream= in the run list). Pieces
  // overlap by more than the longest symbol plus the largest antenna delay, and
  // each one owns the cycles up to the next one's overlap, so every sample and
  // every symbol is judged exactly once. The end marker follows the last piece.
  task stream_check(longint end_cycle, longint piece = 1_000_000);
    localparam longint OVERLAP = 50_000;
    localparam longint KEEP = 100_000;  // grids of predecessors, for the window overlap
    string  stream;
    longint from = model.p;
    longint lo = from;
    longint own_lo = from;
    longint end_of_model = model.horizon;
    int     k = 0;
    int     saved[13];
    int     fd;
    if (!$value$plusargs("capture_dir=%s", stream) || stream == "") begin
      error("the stream check needs +capture_dir");
      return;
    end
    stream = {stream, "/stream"};
    while (1) begin
      longint hi = (lo + piece < end_cycle) ? lo + piece : end_cycle;
      longint own_hi = (hi >= end_cycle) ? hi : hi - OVERLAP;
      wait_until(hi + 16);
      saved = model.cnt;
      model.horizon = (hi + 200_000 < end_of_model) ? hi + 200_000 : end_of_model;
      for (int c = 0; c < 2; c++) model.match(all_descs(c), c);
      model.cnt = saved;
      model.horizon = end_of_model;
      sb.check(lo, hi, lo == from);
      n_errors += tba_capture::write_piece(stream, k, model, mon, lo, hi, own_lo, own_hi, lo - OVERLAP);
      k++;
      if (hi >= end_cycle) break;
      own_lo = own_hi;
      lo = hi - OVERLAP;
      while (mon.cyc_q.size() > 0 && mon.cyc_q[0] < lo) begin
        void'(mon.cyc_q.pop_front());
        void'(mon.iq_q.pop_front());
      end
      for (int c = 0; c < 2; c++)
        foreach (model.syms[c][i]) begin
          tba_sym s = model.syms[c][i];
          if (s.start + KEEP >= lo) break;
          if (s.desc != null) s.desc.grids.delete();
        end
      $display("[env] cycle %0d: piece %0d written up to %0d, %0d errors so far", ctl.cycle, k - 1, hi,
               sb.n_errors);
    end
    fd = $fopen({stream, "/end"}, "w");
    if (fd == 0) error({"cannot write ", stream, "/end"});
    else begin
      $fdisplay(fd, "end pieces %0d cycles %0d", k, end_cycle - from);
      $fclose(fd);
    end
  endtask

  function void summary(string test);
    int total = n_errors + sb.n_errors + ddr.n_errors + bus.n_errors + tb_errors + mon.n_unknown;
    $display("[env] DDR: %0d read bursts, %0d beats, %0d status writes, at most %0d reads and %0d writes in flight",
             ddr.n_ar, ddr.n_r_beats, ddr.n_aw, ddr.max_reads, ddr.max_writes);
    if (n_valid_in_reset != 0) begin
      $error("[env] DAC valid high in %0d reset cycles", n_valid_in_reset);
      total++;
    end
    if (total == 0) $display("RESULT: PASS %s", test);
    else $error("RESULT: FAIL %s with %0d errors", test, total);
  endfunction
endclass
