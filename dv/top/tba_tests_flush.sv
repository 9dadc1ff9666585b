class tba_flush_tests extends tba_test_base;
  localparam int unsigned FLUSH_DRAIN = 1024;
  localparam int unsigned LEAD = 2000;       // first record this long after the lock
  localparam int unsigned RELOCK_GAP = 1100; // probe pulse after the relock

  int write_lat;

  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "flush_idle_ring": flush_idle_ring(cfg);
      default: env.error({"unknown flush test ", name});
    endcase
    env.summary(name);
  endtask

  // Write with the bus idle, updating in cycle u
  task write_at(bit [11:0] addr, bit [31:0] data, longint u, output longint r);
    bit [1:0] resp;
    env.wait_until(u - write_lat);
    env.bus.write(addr, data, resp, r);
    if (resp != 0 || r != u)
      env.error($sformatf("write of %h updated in cycle %0d with response %0d, wanted in %0d", addr, r, resp, u));
  endtask

  // RELOCK RIGHT AFTER A RECORD, RINGS IDLE
  // Both rings run with nothing posted. Each round locks, then relocks with
  // its update 0 to 3 cycles after the record of symbol 0 of carrier 0. With
  // nothing in flight the flush must end at the first chance after the drain,
  // and a pulse shortly after must lock.
  task flush_idle_ring(tba_cfg cfg);
    longint    p;
    longint    rec;
    longint    r;
    longint    t0;
    longint    at;
    longint    flush_end;
    bit [1:0]  resp;
    bit [31:0] v;
    tba_sym    s;

    cfg.car_en = '{1, 1};
    cfg.advance = tba_pkg::ADVANCE_MAX - LEAD;
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 16);

    // write latency with the bus idle, from ADVANCE written again
    env.bus.stall_pct = 0;
    t0 = env.ctl.cycle;
    env.bus.write(tba_pkg::REG_ADVANCE, cfg.advance, resp, r);
    write_lat = int'(r - t0);

    p = env.ctl.cycle + 400;
    env.pulse.start(p);
    for (int off = 0; off < 4; off++) begin
      env.plan(cfg, p, p + 2 * LEAD);
      s = env.model.syms[0][0];
      rec = s.start - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD;
      env.wait_until(p + 100);
      env.bus.rd(tba_pkg::REG_STATUS, v);
      if (!v[0]) env.error($sformatf("offset %0d: not locked 100 cycles after the pulse at %0d", off, p));

      write_at(tba_pkg::REG_CTRL, 32'h2, rec + off, r);
      $display("[test] offset %0d: lock at %0d, record of carrier 0 symbol 0 in %0d, relock in %0d",
               off, p, rec, r);

      // busy through the drain, low right after it
      env.wait_until(r + FLUSH_DRAIN - 100);
      env.bus.rd(tba_pkg::REG_STATUS, v);
      at = env.bus.last_ar + 1;
      if (!v[2] && at <= r + FLUSH_DRAIN)
        env.error($sformatf("offset %0d: flush busy low in cycle %0d, inside the drain", off, at));
      flush_end = -1;
      do begin
        env.bus.rd(tba_pkg::REG_STATUS, v);
        at = env.bus.last_ar + 1;
        if (!v[2]) flush_end = at;
      end while (flush_end < 0 && env.ctl.cycle < r + 40000);
      $display("[test] offset %0d: flush busy low by cycle %0d (relock + %0d)", off, flush_end, flush_end - r);
      if (flush_end < 0 || flush_end > r + FLUSH_DRAIN + 2 + 16)
        env.error($sformatf("offset %0d: flush busy until cycle %0d, relock + %0d, with the rings idle (at most + %0d)",
                            off, flush_end < 0 ? env.ctl.cycle : flush_end,
                            (flush_end < 0 ? env.ctl.cycle : flush_end) - r, FLUSH_DRAIN + 18));

      // the pulse after the expected drain must lock
      p = r + RELOCK_GAP + 20 * off;
      if (p <= env.ctl.cycle) p = env.ctl.cycle + 20;
      env.pulse.shift_next(p);
      env.wait_until(p + 100);
      env.bus.rd(tba_pkg::REG_STATUS, v);
      if (!v[0]) env.error($sformatf("offset %0d: pulse at %0d, relock + %0d, did not lock", off, p, p - r));
      if (v[2]) env.error($sformatf("offset %0d: flush busy at lock + 100", off));
      if (!v[0]) begin
        p = env.ctl.cycle + 400;
        env.pulse.shift_next(p);
        env.wait_until(p + 10);
      end
    end
  endtask
endclass
