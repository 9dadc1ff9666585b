class tba_flush_tests extends tba_test_base;
  localparam int unsigned FLUSH_DRAIN = 1024;
  localparam int unsigned FLUSH_END_MAX = FLUSH_DRAIN + 3;  // STATUS reads idle from here with nothing to drain
  localparam int unsigned LEAD = 2000;       // first record this long after the lock
  localparam int unsigned RELOCK_GAP = 1100; // probe pulse after the relock
  localparam int unsigned MARGIN = 300;      // ring events kept this far from records and deadlines
  localparam longint OLD_DRAIN = 2 + tba_pkg::L_OUT + 4 * 63;

  int       write_lat;
  int       read_lat;
  int       rb_list[6] = '{6, 15, 25, 50, 75, 100};
  int       win_list[4] = '{0, 16, 32, 64};

  // ring stops of the lock in force, as update cycles
  longint   stop_at[2][$];
  longint   run_at[2][$];
  longint   relock_at = -1;
  longint   plan_at[$];
  int       plan_ring[$];

  // symbols whose jobs a stop may or may not have caught, by carrier * KEY + index
  localparam int KEY = 1000000;
  bit       unsettled[int];
  tba_desc  held[int];
  bit [3:0] chosen[int];

  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "flush_idle_ring": flush_idle_ring(cfg);
      "flush_abort_grid": flush_abort_grid(cfg);
      "flush_abort_runs": flush_abort_runs(cfg);
      default: env.error({"unknown flush test ", name});
    endcase
    env.summary(name);
  endtask

  function bit [11:0] ring_reg(int c, bit [11:0] offset);
    return tba_pkg::REG_RING_BASE + 12'(c) * tba_pkg::REG_RING_STRIDE + offset;
  endfunction

  // Bus latencies with the bus idle and no stalls, from ADVANCE written again
  task measure_latency(tba_cfg cfg);
    bit [1:0]  resp;
    bit [31:0] v;
    longint    t0;
    longint    r;
    env.bus.stall_pct = 0;
    t0 = env.ctl.cycle;
    env.bus.write(tba_pkg::REG_ADVANCE, cfg.advance, resp, r);
    write_lat = int'(r - t0);
    t0 = env.ctl.cycle;
    env.bus.rd(tba_pkg::REG_ADVANCE, v);
    read_lat = int'(env.bus.last_ar + 1 - t0);
  endtask

  // Write with the bus idle, updating in cycle u
  task write_at(bit [11:0] addr, bit [31:0] data, longint u, output longint r);
    bit [1:0] resp;
    env.wait_until(u - write_lat);
    env.bus.write(addr, data, resp, r);
    if (resp != 0 || r != u)
      env.error($sformatf("write of %h updated in cycle %0d with response %0d, wanted in %0d", addr, r, resp, u));
  endtask

  // Read with the bus idle, its value taken in cycle at
  task read_at(bit [11:0] addr, longint at, output bit [31:0] v);
    env.wait_until(at - read_lat);
    env.bus.rd(addr, v);
    if (env.bus.last_ar + 1 != at)
      env.error($sformatf("read of %h took its value in cycle %0d, wanted in %0d", addr, env.bus.last_ar + 1, at));
  endtask

  // Polls STATUS until the flush is over; returns the first cycle read idle
  task wait_flush(longint r, output longint flush_end);
    bit [31:0] v;
    flush_end = -1;
    do begin
      env.bus.rd(tba_pkg::REG_STATUS, v);
      if (!v[2]) flush_end = env.bus.last_ar + 1;
    end while (flush_end < 0 && env.ctl.cycle < r + 40000);
    if (flush_end < 0) env.error($sformatf("flush still busy 40,000 cycles after the relock in cycle %0d", r));
    else $display("[test] flush over by cycle %0d (relock + %0d)", flush_end, flush_end - r);
  endtask

  // The old stream has left by r + OLD_DRAIN, and no valid follows until the
  // new lock. Every word from cycle from to the new lock is zero.
  function void check_quiet(longint from, longint r, longint p);
    int i = env.mon.first_at(r + OLD_DRAIN + 1);
    if (i < env.mon.cyc_q.size() && env.mon.cyc_q[i] <= p)
      env.error($sformatf("DAC valid in cycle %0d between the relock at %0d and the new lock at %0d",
                          env.mon.cyc_q[i], r, p));
    for (int k = env.mon.first_at(from); k < env.mon.first_at(p + 1); k++)
      if (env.mon.iq_q[k] != '0) begin
        env.error($sformatf("DAC word %h in cycle %0d, relock at %0d", env.mon.iq_q[k], env.mon.cyc_q[k], r));
        break;
      end
  endfunction

  // RELOCK RIGHT AFTER A RECORD, RINGS IDLE
  // Both rings run with nothing posted. Each round locks, then relocks with
  // its update 0 to 3 cycles after the record of symbol 0 of carrier 0. With
  // nothing in flight the flush must end at the first chance after the drain,
  // so STATUS reads busy in r + 1,022 and idle in r + 1,027, and a pulse
  // shortly after must lock.
  task flush_idle_ring(tba_cfg cfg);
    longint    p;
    longint    rec;
    longint    r;
    longint    at;
    longint    flush_end;
    bit [31:0] v;
    tba_sym    s;

    cfg.car_en = '{1, 1};
    cfg.advance = tba_pkg::ADVANCE_MAX - LEAD;
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 16);
    measure_latency(cfg);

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

      // busy to the end of the drain, idle two cycles after the first chance to end
      read_at(tba_pkg::REG_STATUS, r + FLUSH_END_MAX - 5, v);
      if (!v[2]) env.error($sformatf("offset %0d: flush busy low in cycle relock + %0d, inside the drain", off,
                                     FLUSH_END_MAX - 5));
      read_at(tba_pkg::REG_STATUS, r + FLUSH_END_MAX, v);
      if (v[2]) env.error($sformatf("offset %0d: flush busy in cycle relock + %0d with the rings idle", off,
                                    FLUSH_END_MAX));
      flush_end = v[2] ? -1 : r + FLUSH_END_MAX;
      while (flush_end < 0 && env.ctl.cycle < r + 40000) begin
        env.bus.rd(tba_pkg::REG_STATUS, v);
        at = env.bus.last_ar + 1;
        if (!v[2]) flush_end = at;
      end
      $display("[test] offset %0d: flush busy low by cycle %0d (relock + %0d)", off, flush_end, flush_end - r);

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

  // ABORT AND RELOCK DURING A GRID BURST
  // Only carrier c (+car=c) sends, three symbols in a special subframe 0,
  // with reads of 800 to 983 cycles. While the first grid burst is in flight
  // ring c is aborted and the relock follows at once. The new lock has SFN 1
  // and descriptors for symbols 1 and 2 only, so symbol 0 is a missing zero
  // symbol and 1 and 2 must play in their own slots.
  task flush_abort_grid(tba_cfg cfg);
    int        c = 0;
    longint    p1;
    longint    p2;
    longint    u;
    longint    r;
    longint    flush_end;
    bit [1:0]  resp;
    bit [31:0] st;
    tba_cfg    cfg2;
    tba_desc   old[$];
    int        earlier[13] = '{default: 0};

    void'($value$plusargs("car=%d", c));
    env.ddr.lat_min = 800;
    env.ddr.lat_max = 983;
    cfg.car_en = '{0, 0};
    cfg.car_en[c] = 1;
    cfg.tdd = '{2'd1, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2};
    cfg.dwpts_norm = 6592;
    foreach (cfg.ant_delay[a]) cfg.ant_delay[a] = $urandom_range(63);
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int k = 0; k < 2; k++) env.sw.setup_ring(k, 40'h80_0000_1000 + 40'h1_0000 * k, 16);
    measure_latency(cfg);

    // first lock, symbols 0 to 2 posted well ahead
    p1 = env.ctl.cycle + 3000;
    env.plan(cfg, p1, p1 + 200000);
    for (int i = 0; i < 3; i++) env.sw.post(env.desc_for(env.model.syms[c][i]));
    env.pulse.start(p1);
    env.wait_until(p1);
    while (env.ddr.rq[0].size() == 0 && env.ctl.cycle < p1 + 20000) @(negedge env.ctl.clk);
    if (env.ddr.rq[0].size() == 0) begin
      env.error("no grid burst in flight within 20,000 cycles of the lock");
      return;
    end
    env.bus.write(ring_reg(c, tba_pkg::RING_CTRL), 32'h3, resp, u);
    write_at(tba_pkg::REG_CTRL, 32'h2, u + 3, r);
    $display("[test] car %0d: lock at %0d, abort of ring %0d in %0d with %0d grid bursts in flight, relock in %0d",
             c, p1, c, u, env.ddr.rq[0].size(), r);

    wait_flush(r, flush_end);

    // Symbol 0 had a grid burst in flight, so its descriptor is aborted with
    // that antenna undelivered. A later descriptor's read may still have been
    // in flight, which leaves it unwritten.
    foreach (env.sw.descs[c][i]) old.push_back(env.sw.descs[c][i]);
    foreach (old[i]) begin
      st = env.sw.status_of(old[i]);
      if (i == 0 && (st[31] != 1'b1 || st[30:12] != '0 || st[7:0] != tba_pkg::DSTAT_ABORTED || st[11:8] == '0))
        env.error($sformatf("first lock, descriptor of symbol 0: status %h, expected aborted with an undelivered antenna", st));
      if (i > 0 && st != 32'd0 && (st[31] != 1'b1 || st[30:12] != '0 || st[7:0] != tba_pkg::DSTAT_ABORTED))
        env.error($sformatf("first lock, descriptor of symbol %0d: status %h, expected aborted or unwritten", i, st));
    end

    // second lock: enable edges, SFN 1, symbol 0 left missing
    for (int k = 0; k < 2; k++) env.sw.restart_ring(k);
    env.bus.wr(tba_pkg::REG_SFN_INIT, 32'd1);
    cfg2 = cfg.copy();
    cfg2.sfn_init = 1;
    p2 = env.ctl.cycle + 2000;
    length = cycles(180000);
    env.plan(cfg2, p2, p2 + length);
    for (int i = 1; i < 3; i++) env.sw.post(env.desc_for(env.model.syms[c][i]));
    env.pulse.shift_next(p2);
    $display("[test] new lock pulse at %0d (relock + %0d)", p2, p2 - r);
    env.wait_until(p2 + length);

    // the first lock's symbols start after the relock, so no word of it is sent
    check_quiet(p1, r, p2);
    env.finish(p2, p2 + length, 1, earlier);
    if (env.model.syms[c][0].why != "missing descriptor" || env.model.syms[c][1].desc == null ||
        env.model.syms[c][2].desc == null)
      env.error("the model does not have symbol 0 missing and symbols 1 and 2 served");
  endtask

  // RING ABORTS AROUND A RELOCK
  // Both carriers, rings of 64, reads of 10 to 983 cycles, ADVANCE_MAX and a
  // drawn frame bank. Each antenna carries one carrier, so the jobs an abort
  // catches can be told apart per stream. Descriptors cover the first three
  // symbols of each carrier. The abort times are counted from output time 0
  // of the lock in force; a ring that is not running gets an enable edge and
  // a doorbell once it is idle, so each abort stops a running ring. The relock
  // updates 3 cycles after the last abort of the first lock, and the second
  // lock (SFN 1) runs through symbol 6 of subframe 0.
  task flush_abort_runs(tba_cfg cfg);
    longint    at1[4] = '{-49972, -27049, 76358, 133095};
    int        ring1[4] = '{0, 0, 1, 0};
    longint    at2[6] = '{-48573, -36523, 65739, 116419, 122644, 132534};
    int        ring2[6] = '{1, 1, 0, 1, 0, 0};
    longint    p1;
    longint    p2;
    longint    u;
    longint    r;
    longint    flush_end;
    bit [31:0] v[13];
    int        earlier[13];
    tba_cfg    cfg2;

    // frame bank and reads drawn from the seed
    env.ddr.lat_min = 10;
    env.ddr.lat_max = 983;
    cfg.car_en = '{1, 1};
    for (int c = 0; c < 2; c++) begin
      cfg.n_rb[c] = rb_list[$urandom_range(5)];
      cfg.fft_shift[c] = tba_cfg::shift_for(cfg.n_rb[c]);
      cfg.set_window(c, win_list[$urandom_range(3)]);
    end
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    for (int a = 0; a < 4; a++)
      for (int c = 0; c < 2; c++) cfg.gain[2*a+c] = (a % 2 == c) ? 16'($urandom_range(16'h8000, 16'h4000)) : 16'h0000;
    foreach (cfg.ant_delay[a]) cfg.ant_delay[a] = $urandom_range(63);
    $display("[test] bank: RBs %0d %0d, windows %0d %0d, delays %0d %0d %0d %0d", cfg.n_rb[0], cfg.n_rb[1],
             cfg.win_len[0], cfg.win_len[1], cfg.ant_delay[0], cfg.ant_delay[1], cfg.ant_delay[2], cfg.ant_delay[3]);

    // first lock
    env.sw.write_config(cfg);
    env.sw.commit();
    measure_latency(cfg);
    for (int c = 0; c < 2; c++) begin
      env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 64);
      run_at[c].delete();
      stop_at[c].delete();
      run_at[c].push_back(env.ctl.cycle);
    end
    p1 = env.ctl.cycle + 3000;
    env.plan(cfg, p1, p1 + 260000);
    post_first(3);
    env.pulse.start(p1);
    relock_at = -1;
    plan_at.delete();
    plan_ring.delete();
    foreach (at1[i]) begin
      plan_at.push_back(at1[i]);
      plan_ring.push_back(ring1[i]);
    end
    run_aborts(u);
    write_at(tba_pkg::REG_CTRL, 32'h2, u + 3, r);
    relock_at = r;
    $display("[test] first lock at %0d, relock in %0d (output time %0d)", p1, r, r - out_zero());

    // first lock up to the relock
    env.model.horizon = r;
    match_all();
    earlier = env.model.cnt;
    env.sb.check(p1, r + tba_pkg::L_OUT);
    wait_flush(r, flush_end);
    env.read_counters(v);
    for (int i = 0; i <= 6; i++)
      if (v[i] != earlier[i])
        env.error($sformatf("after the first lock: counter %0d is %0d, model says %0d", i, v[i], earlier[i]));
    check_stop_status(r + 1_000_000);

    // second lock
    for (int c = 0; c < 2; c++) begin
      env.sw.restart_ring(c);
      run_at[c].delete();
      stop_at[c].delete();
      run_at[c].push_back(env.ctl.cycle);
    end
    unsettled.delete();
    held.delete();
    chosen.delete();
    relock_at = -1;
    env.bus.wr(tba_pkg::REG_SFN_INIT, 32'd1);
    cfg2 = cfg.copy();
    cfg2.sfn_init = 1;
    p2 = env.ctl.cycle + 3000;
    length = cycles(330000);
    env.plan(cfg2, p2, p2 + length);
    post_first(3);
    env.pulse.shift_next(p2);
    plan_at.delete();
    plan_ring.delete();
    foreach (at2[i]) begin
      plan_at.push_back(at2[i]);
      plan_ring.push_back(ring2[i]);
    end
    run_aborts(u);
    env.wait_until(p2 + length);
    check_quiet(r + OLD_DRAIN + 1, r, p2);

    // which of the two outcomes each stream of an unsettled symbol took
    match_all();
    choose_outcomes();
    match_all();
    finish_stops(p2, p2 + length, earlier);
  endtask

  function longint out_zero();
    return env.model.frame_start(0) - tba_pkg::L_OUT;
  endfunction

  // Descriptors for the first n symbols of each carrier, posted at once
  task post_first(int n);
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < n; i++) env.sw.post(env.desc_for(env.model.syms[c][i]));
  endtask

  // The planned aborts in time order. A ring that is not running waits for
  // idle and then gets its enable edge and a doorbell.
  task run_aborts(output longint u);
    bit [1:0]  resp;
    bit [31:0] v;
    longint    o0 = out_zero();
    longint    run;
    longint    bell;
    u = -1;
    foreach (plan_at[i]) begin
      int c = plan_ring[i];
      env.bus.rd(ring_reg(c, tba_pkg::RING_STATUS), v);
      if (v[1:0] != tba_pkg::RING_RUNNING) begin
        while (v[1:0] != tba_pkg::RING_IDLE && env.ctl.cycle < o0 + plan_at[i])
          env.bus.rd(ring_reg(c, tba_pkg::RING_STATUS), v);
        env.bus.write(ring_reg(c, tba_pkg::RING_CTRL), 32'h0, resp, run);
        env.bus.write(ring_reg(c, tba_pkg::RING_CTRL), 32'h1, resp, run);
        env.bus.write(ring_reg(c, tba_pkg::RING_TAIL), env.sw.tail[c], resp, bell);
        run_at[c].push_back(run);
        $display("[test] ring %0d enabled again in %0d (output time %0d)", c, run, run - o0);
      end
      write_at(ring_reg(c, tba_pkg::RING_CTRL), 32'h3, o0 + plan_at[i], u);
      stop_at[c].push_back(u);
      $display("[test] ring %0d abort in %0d (output time %0d), %0d reads in flight", c, u, u - o0,
               env.ddr.reads_open);
    end
  endtask

  // EXPECTED OUTCOMES UNDER RING STOPS
  // Ring order as in the reference model, with every abort of the lock in
  // force. An abort retires the descriptors fetched before it as aborted and
  // turns the carrier's open symbols into zero symbols without an event. A
  // served symbol whose start deadline is not clearly before the abort may
  // have had its jobs taken by the IFFT or not; both outcomes are legal, per
  // stream, and choose_outcomes() records which one each stream shows.
  function bit running(int c, longint t);
    longint last_run = -(longint'(1) << 62);
    longint last_stop = -(longint'(1) << 62);
    foreach (run_at[c][i]) if (run_at[c][i] < t && run_at[c][i] > last_run) last_run = run_at[c][i];
    foreach (stop_at[c][i]) if (stop_at[c][i] < t && stop_at[c][i] > last_stop) last_stop = stop_at[c][i];
    return last_run > last_stop;
  endfunction

  function void check_clear(int c, longint t, string what, tba_sym s);
    foreach (run_at[c][i])
      if (run_at[c][i] > t - MARGIN && run_at[c][i] < t + MARGIN)
        env.error($sformatf("car %0d sym %0d: %s in %0d within %0d cycles of the enable in %0d", c, s.sym, what, t,
                            MARGIN, run_at[c][i]));
    foreach (stop_at[c][i])
      if (stop_at[c][i] > t - MARGIN && stop_at[c][i] < t + MARGIN)
        env.error($sformatf("car %0d sym %0d: %s in %0d within %0d cycles of the abort in %0d", c, s.sym, what, t,
                            MARGIN, stop_at[c][i]));
  endfunction

  function void match_all();
    foreach (env.model.cnt[i]) env.model.cnt[i] = 0;
    env.model.n_served = '{0, 0};
    for (int c = 0; c < 2; c++) match_stops(c, env.sw.descs[c]);
  endfunction

  function void match_stops(int c, tba_desc descs[$]);
    int k = 0;
    int next = 0;
    foreach (descs[i]) begin
      descs[i].exp_code = 0;
      descs[i].exp_ants = '0;
      descs[i].used = 0;
    end
    foreach (env.model.syms[c][i]) begin
      tba_sym s = env.model.syms[c][i];
      int     key = c * KEY + i;
      longint rec = s.start - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD + c;
      longint start_dl = s.start - tba_pkg::L_OUT - tba_pkg::START_LEAD;
      longint stop = -1;
      bit     by_relock = 0;
      if (!s.tx || s.deadline >= env.model.horizon) continue;
      s.desc = null;
      s.why = "";
      foreach (s.zero_ant[a]) s.zero_ant[a] = 0;
      if (relock_at >= 0 && rec >= relock_at) continue;

      // aborts before the record retire what was fetched
      while (next < stop_at[c].size() && stop_at[c][next] < rec) begin
        while (k < descs.size() && descs[k].visible >= 0 && descs[k].visible < stop_at[c][next]) begin
          env.model.consume(descs[k], tba_pkg::DSTAT_ABORTED, '0);
          k++;
        end
        next++;
      end
      check_clear(c, rec, "record", s);
      if (next < stop_at[c].size()) stop = stop_at[c][next];
      if (relock_at >= 0 && (stop < 0 || relock_at < stop)) begin
        stop = relock_at;
        by_relock = 1;
      end

      if (k < descs.size() && descs[k].visible >= 0 && descs[k].visible <= s.deadline &&
          descs[k].sfn == s.sfn && descs[k].sf == s.sf && descs[k].sym == s.sym) begin
        tba_desc d = descs[k];
        k++;
        if (stop >= 0 && start_dl >= stop - 200) begin
          unsettled[key] = 1;
          held[key] = d;
          if (!by_relock && chosen.exists(key)) begin
            s.desc = d;
            foreach (s.zero_ant[a]) s.zero_ant[a] = chosen[key][a];
            if (chosen[key] != '0) s.why = "ring abort";
          end
        end else begin
          s.desc = d;
          env.model.n_served[c]++;
          env.model.serve(d, s);
        end
        continue;
      end

      if (stop >= 0 && stop < s.deadline) begin
        if (by_relock) continue;
        s.why = "ring abort";
      end else begin
        check_clear(c, s.deadline, "descriptor deadline", s);
        if (running(c, s.deadline)) begin
          s.why = "missing descriptor";
          env.model.cnt[0]++;
        end else s.why = "ring idle";
      end
      foreach (s.zero_ant[a]) s.zero_ant[a] = 1;
    end

    // aborts after the last record
    while (next < stop_at[c].size()) begin
      while (k < descs.size() && descs[k].visible >= 0 && descs[k].visible < stop_at[c][next]) begin
        env.model.consume(descs[k], tba_pkg::DSTAT_ABORTED, '0);
        k++;
      end
      next++;
    end
  endfunction

  // Per stream of an unsettled symbol: exact zeros inside the gate, away from
  // the neighbours' windows, take the zero outcome, anything else the served
  // one, which the sample check then holds to the model.
  function void choose_outcomes();
    foreach (unsettled[key]) begin
      int       c = key / KEY;
      tba_sym   s = env.model.syms[c][key % KEY];
      bit [3:0] z = '0;
      for (int a = 0; a < 4; a++) begin
        longint st = env.model.dac_start(s, a);
        longint lo = st + 16 * (s.win_len + 32);
        longint hi = st + 16 * s.gate_len - 16 * 32;
        bit     any = 0;
        if (env.model.bank(s.frame).gain[2*a+c] == 0) continue;
        for (int n = env.mon.first_at(lo); n < env.mon.cyc_q.size() && env.mon.cyc_q[n] < hi; n++)
          if (tba_dac_monitor::lane(env.mon.iq_q[n], a) != 0) begin
            any = 1;
            break;
          end
        z[a] = !any;
      end
      chosen[key] = z;
      $display("[test] car %0d sf %0d sym %0d caught by an abort on antennas %b", c, s.sf, s.sym, z);
    end
  endfunction

  // Descriptors of unsettled symbols: done, or aborted if a grid was still on its way
  task check_stop_status(longint to);
    env.check_status(to);
    foreach (held[key]) begin
      tba_desc   d = held[key];
      bit [31:0] st = env.sw.status_of(d);
      if (st[31] != 1'b1 || st[30:12] != '0 ||
          !((st[7:0] == tba_pkg::DSTAT_DONE && st[11:8] == '0) || st[7:0] == tba_pkg::DSTAT_ABORTED))
        env.error($sformatf("descriptor car %0d ring %0d (sf %0d sym %0d) caught by an abort: status %h, expected done or aborted",
                            d.car, d.ring_idx, d.sf, d.sym, st));
    end
  endtask

  // Counters, descriptor status, DAC samples and capture of the lock in force
  task finish_stops(longint from, longint to, int earlier[13]);
    bit [31:0] v[13];
    env.read_counters(v);
    for (int i = 0; i <= 6; i++) begin
      int exp = env.model.cnt[i] + earlier[i];
      $display("[env] counter %0d is %0d (model %0d)", i, v[i], exp);
      if (v[i] != exp) env.error($sformatf("counter %0d is %0d, model says %0d", i, v[i], exp));
    end
    check_stop_status(to);
    env.check_regs();
    env.sb.check(from, to, 1);
    env.sb.report();
    if (env.capture_dir != "") env.n_errors += tba_capture::write(env.capture_dir, env.model, env.mon, from, to);
  endtask
endclass
