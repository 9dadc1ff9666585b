// Error response of one chosen write burst of a ring
class tba_rx_bus_err;
  int           ring;
  bit           header;
  int           skip;       // bursts of that kind and ring to let pass first
  int           symbol;     // header of this symbol (PRACH: repetition) only, -1 for any
  bit [1:0]     resp;
  tba_rx_wburst hit;
endclass

class tba_rx_bus_tests;
  localparam longint SYMBOL_CYCLES = 16 * 2192;
  localparam longint SUBFRAME_CYCLES = 16 * 30720;
  localparam bit [11:0] RING_REGS = 12'h100;
  localparam int EVT_RING_FULL = 7;
  localparam int EVT_BUS_ERR = 9;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;
  localparam longint ERROR_SEEN_WAIT = 20000;         // header error response to ERROR read by software
  localparam longint ERROR_SPAN = 3 * SYMBOL_CYCLES / 2;  // ring left in ERROR this long
  localparam longint BASE_MOVE = 64'h10_0000;
  localparam int CONS_READ_CYCLES = 1000;
  localparam int LAST_NORMAL_SYMBOL = 13;

  tba_rx_env env;
  string     name;
  longint    s0;

  tba_rx_bus_err plan[$];
  tba_rx_bus_err used[$];
  int            seen_data[4];
  int            seen_hdr[4];

  // first slot expected after a restart from ERROR
  int     restart_ring[$];
  longint restart_at[$];
  int     restart_slot[$];
  int     restart_seq[$];

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.name = name;
    this.s0 = s0;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_bus_tests t;
    if (!(name inside {"bus_err_sym", "bus_err_prach", "bus_err_irq", "bus_err_stop", "ring_place", "ring_cons"}))
      return;
    t = new(env, name, s0);
    // ERROR is left to the test, which restarts the ring itself
    env.sw.auto_restart = 0;
    if (env.ddr.lat_min < 4) env.ddr.lat_min = 4;
    fork
      t.inject();
    join_none
    fork
      case (name)
        "bus_err_sym": t.bus_err_sym();
        "bus_err_prach": t.bus_err_prach();
        "bus_err_irq": t.bus_err_irq();
        "bus_err_stop": t.bus_err_stop();
        "ring_place": t.ring_place();
        "ring_cons": t.ring_cons();
        default: ;
      endcase
    join_none
  endtask

  function bit [11:0] ring_reg(int r, bit [11:0] offset);
    return RING_REGS + 12'(64 * r) + offset;
  endfunction

  task expect_reg(string what, bit [11:0] addr, bit [31:0] mask, bit [31:0] want);
    bit [31:0] v;
    env.sw.read(addr, v);
    if ((v & mask) != want) env.error($sformatf("%s reads %h, expected %h", what, v & mask, want));
  endtask

  task expect_ring(int r, string what, bit [11:0] offset, bit [31:0] want);
    expect_reg($sformatf("ring %0d %s", r, what), ring_reg(r, offset), 32'hFFFF_FFFF, want);
  endtask

  // ERROR INJECTION
  // The response of a burst is chosen in the first falling edge after its
  // last beat. The DDR model answers no earlier than four cycles after that,
  // so the choice always comes first, and a header is chosen by its content.
  function tba_rx_bus_err add_error(int r, bit header, int skip, bit [1:0] resp, int symbol = -1);
    tba_rx_bus_err e = new();
    e.ring = r;
    e.header = header;
    e.skip = skip;
    e.resp = resp;
    e.symbol = symbol;
    plan.push_back(e);
    used.push_back(e);
    return e;
  endfunction

  task inject();
    int next = 0;
    tba_rx_wburst waiting[$];
    forever begin
      @(negedge env.ctl.clk);
      while (next < env.ddr.all_bursts.size()) begin
        tba_rx_wburst w = env.ddr.all_bursts[next++];
        if (w.ring >= 0) waiting.push_back(w);
      end
      // bursts complete in the order of their addresses
      while (waiting.size() > 0 && waiting[0].w_at > 0) choose(waiting.pop_front());
    end
  endtask

  function void choose(tba_rx_wburst w);
    longint key = longint'(w.ring) * 4096 + w.slot;
    bit [31:0] word0 = env.ddr.open.exists(key) ? env.ddr.open[key].hdr[0] : '1;
    foreach (plan[i])
      if (plan[i].ring == w.ring && plan[i].header == w.header &&
          (plan[i].symbol < 0 || (w.header && int'(word0[17:14]) == plan[i].symbol))) begin
        if (plan[i].skip > 0) plan[i].skip--;
        else begin
          w.resp = plan[i].resp;
          plan[i].hit = w;
          $display("[bus] cycle %0d: ring %0d slot %0d %s burst %h answered %s", env.now(), w.ring, w.slot,
                   w.header ? $sformatf("header (word 0 %h)", word0) : $sformatf("antenna %0d data", w.ant), w.addr,
                   w.resp == DECERR ? "DECERR" : "SLVERR");
          plan.delete(i);
        end
        return;
      end
  endfunction

  task wait_response(tba_rx_bus_err e, longint limit);
    while ((e.hit == null || e.hit.b_at < 0) && env.now() < limit) @(negedge env.ctl.clk);
  endtask

  function int published(int r);
    int n = 0;
    foreach (env.ddr.closed[k]) if (env.ddr.closed[k].ring == r && env.ddr.closed[k].header.resp == 2'b00) n++;
    return n;
  endfunction

  task clear_bus_irq();
    env.sw.write(tba_rx_pkg::RX_REG_IRQ_STATUS, 32'd1 << EVT_BUS_ERR);
    expect_reg("IRQ_STATUS bus error bit after its clear", tba_rx_pkg::RX_REG_IRQ_STATUS, 32'd1 << EVT_BUS_ERR, 0);
  endtask

  // RING IN ERROR
  // After an error answer to the header of slot i: ERROR, RUN reading 0,
  // RXR_ERR_SLOT and PROD at i, the sequence number where it was, the bus
  // error interrupt, and no write of the ring until software starts it
  // again. While in ERROR the ring takes a new base, and with clear set its
  // indices are cleared. The next slot is checked at the end of the run.
  task error_state(tba_rx_bus_err e, bit clear, bit move, longint restart_after = 0, bit next_slot = 1);
    int        r = e.ring;
    int        slot;
    int        seq;
    longint    err_at;
    longint    start_at;
    bit [31:0] v;
    wait_response(e, env.tcase.run_cycles - ERROR_SPAN);
    if (e.hit == null || e.hit.b_at < 0) begin
      env.error($sformatf("ring %0d: the planned header error response never came", r));
      return;
    end
    slot = e.hit.slot;
    err_at = e.hit.b_at - env.t0;
    seq = published(r);
    while (!env.sw.in_error[r] && env.now() < err_at + ERROR_SEEN_WAIT) @(negedge env.ctl.clk);
    if (!env.sw.in_error[r]) begin
      env.error($sformatf("ring %0d: not in ERROR %0d cycles after the error answer to the header of slot %0d", r,
                          ERROR_SEEN_WAIT, slot));
      return;
    end
    $display("[bus] cycle %0d: ring %0d in ERROR since the header of slot %0d was answered in cycle %0d", env.now(), r,
             slot, err_at);
    expect_ring(r, "RING_STATUS in ERROR", tba_rx_pkg::RXR_STATUS, tba_rx_pkg::RXR_ERROR);
    expect_ring(r, "RING_CTRL in ERROR", tba_rx_pkg::RXR_CTRL, 0);
    expect_ring(r, "RING_ERR_SLOT in ERROR", tba_rx_pkg::RXR_ERR_SLOT, slot);
    expect_ring(r, "RING_PROD in ERROR", tba_rx_pkg::RXR_PROD, slot);
    expect_ring(r, "RING_SEQ in ERROR", tba_rx_pkg::RXR_SEQ, seq);
    expect_reg("IRQ_STATUS bus error bit in ERROR", tba_rx_pkg::RX_REG_IRQ_STATUS, 32'd1 << EVT_BUS_ERR,
               32'd1 << EVT_BUS_ERR);

    // The consumer stays away from the ring until it runs again, so that a
    // poll cut by the CLEAR below cannot read slots a second time.
    begin
      int polls = env.sw.n_polls;
      env.sw.hold[r] = 1;
      while (env.sw.n_polls == polls) @(negedge env.ctl.clk);
    end

    // placement taken in ERROR
    if (move) begin
      env.sw.read(ring_reg(r, tba_rx_pkg::RXR_BASE_LO), v);
      v = v + 32'(BASE_MOVE);
      env.sw.write(ring_reg(r, tba_rx_pkg::RXR_BASE_LO), v);
      expect_ring(r, "RING_BASE_LO written in ERROR", tba_rx_pkg::RXR_BASE_LO, v);
    end

    // indices cleared in ERROR, the sequence number kept
    if (clear) begin
      env.sw.write(ring_reg(r, tba_rx_pkg::RXR_CTRL), 32'd2);
      expect_ring(r, "RING_PROD after CLEAR in ERROR", tba_rx_pkg::RXR_PROD, 0);
      expect_ring(r, "RING_CONS after CLEAR in ERROR", tba_rx_pkg::RXR_CONS, 0);
      expect_ring(r, "RING_ERR_SLOT after CLEAR in ERROR", tba_rx_pkg::RXR_ERR_SLOT, 0);
      expect_ring(r, "RING_SEQ after CLEAR in ERROR", tba_rx_pkg::RXR_SEQ, seq);
      expect_ring(r, "RING_CTRL after CLEAR in ERROR", tba_rx_pkg::RXR_CTRL, 0);
    end

    // no write while in ERROR, across at least one symbol of the ring
    env.wait_case(err_at + ERROR_SPAN > restart_after ? err_at + ERROR_SPAN : restart_after);
    foreach (env.ddr.all_bursts[i])
      if (env.ddr.all_bursts[i].ring == r && env.ddr.all_bursts[i].aw_shown - env.t0 > err_at)
        env.error($sformatf("ring %0d: burst %h shown in cycle %0d while in ERROR since cycle %0d", r,
                            env.ddr.all_bursts[i].addr, env.ddr.all_bursts[i].aw_shown - env.t0, err_at));

    // restart
    env.sw.write(ring_reg(r, tba_rx_pkg::RXR_CTRL), 32'd1);
    start_at = env.sw.run_at[r][$];
    env.sw.hold[r] = 0;
    expect_ring(r, "RING_STATUS after the restart", tba_rx_pkg::RXR_STATUS, tba_rx_pkg::RXR_RUNNING);
    expect_ring(r, "RING_CTRL after the restart", tba_rx_pkg::RXR_CTRL, 1);
    if (next_slot) begin
      restart_ring.push_back(r);
      restart_at.push_back(start_at);
      restart_slot.push_back(clear ? 0 : slot);
      restart_seq.push_back(seq);
    end
    if (clear)
      $display("[bus] cycle %0d: ring %0d restarted after CLEAR, next slot 0 with sequence number %0d", start_at, r,
               seq);
    else $display("[bus] cycle %0d: ring %0d restarted, next slot %0d with sequence number %0d", start_at, r, slot, seq);
  endtask

  // END OF RUN CHECKS
  // Every planned error was given, a data error left its slot published with
  // the bus-error status of its antenna, and a restarted ring wrote its next
  // slot where the ring rules put it.
  task final_checks();
    env.wait_case(env.tcase.run_cycles - 1000);
    foreach (used[i]) begin
      tba_rx_bus_err e = used[i];
      if (e.hit == null || e.hit.b_at < 0) begin
        env.error($sformatf("ring %0d: planned %s error not given", e.ring, e.header ? "header" : "data"));
        continue;
      end
      if (!e.header) begin
        tba_rx_slot_trace t = null;
        foreach (env.ddr.closed[k])
          foreach (env.ddr.closed[k].data[d])
            if (env.ddr.closed[k].data[d] == e.hit) t = env.ddr.closed[k];
        if (t == null) env.error($sformatf("ring %0d slot %0d: no header after a data error", e.ring, e.hit.slot));
        else if (t.header.resp != 2'b00)
          env.error($sformatf("ring %0d slot %0d: header answered %0d in the data error case", e.ring, t.slot,
                              t.header.resp));
        else if (!t.hdr[2][8*e.hit.ant+2])
          env.error($sformatf("ring %0d slot %0d: antenna %0d status %h after a data error", e.ring, t.slot,
                              e.hit.ant, t.hdr[2][8*e.hit.ant+:8]));
        else
          $display("[bus] ring %0d slot %0d: published with antenna %0d status %h after the data error", e.ring,
                   t.slot, e.hit.ant, t.hdr[2][8*e.hit.ant+:8]);
      end
    end
    foreach (restart_ring[i]) begin
      tba_rx_slot_trace next = null;
      foreach (env.ddr.closed[k])
        if (next == null && env.ddr.closed[k].ring == restart_ring[i] &&
            env.ddr.closed[k].header.aw_shown - env.t0 > restart_at[i])
          next = env.ddr.closed[k];
      if (next == null) env.error($sformatf("ring %0d: no slot after the restart", restart_ring[i]));
      else if (next.slot != restart_slot[i] || next.hdr[3] != 32'(restart_seq[i]))
        env.error($sformatf("ring %0d: first slot after the restart at index %0d sequence number %0d, expected %0d and %0d",
                            restart_ring[i], next.slot, next.hdr[3], restart_slot[i], restart_seq[i]));
      else
        $display("[bus] ring %0d: first slot after the restart at index %0d, sequence number %0d", restart_ring[i],
                 next.slot, next.hdr[3]);
    end
  endtask

  // SYMBOL RINGS
  // Ring 0: DECERR on a data burst of its first slot, then DECERR on the
  // header of its fifth slot, cleared and moved in ERROR. Ring 1: SLVERR
  // on the header of its second slot, restarted at the same PROD.
  task bus_err_sym();
    tba_rx_bus_err data0;
    tba_rx_bus_err hdr0;
    tba_rx_bus_err hdr1;
    data0 = add_error(0, 0, $urandom_range(7), DECERR);
    hdr1 = add_error(1, 1, 1, SLVERR);
    hdr0 = add_error(0, 1, 4, DECERR);
    fork
      final_checks();
    join_none
    while (env.t0 < 0) @(negedge env.ctl.clk);
    wait_response(data0, env.tcase.run_cycles);
    repeat (4) @(negedge env.ctl.clk);
    if (hdr1.hit != null || hdr0.hit != null) env.error("a header error came before the bus error bit was cleared");
    clear_bus_irq();
    error_state(hdr1, 0, 0);
    clear_bus_irq();
    error_state(hdr0, 1, 1);
  endtask

  // PRACH RINGS
  // Ring 3: DECERR on the header of its first slot, moved in ERROR and left
  // there over the second occasion, then restarted at the same PROD ahead
  // of the third. Then SLVERR on a data burst of ring 2 and DECERR on one of
  // ring 3, in their next slots.
  task bus_err_prach();
    tba_rx_bus_err hdr3;
    hdr3 = add_error(3, 1, 0, DECERR);
    fork
      final_checks();
    join_none
    while (env.t0 < 0) @(negedge env.ctl.clk);
    error_state(hdr3, 0, 1, s0 + 5 * SUBFRAME_CYCLES / 2);
    clear_bus_irq();
    void'(add_error(2, 0, $urandom_range(7), SLVERR));
    void'(add_error(3, 0, $urandom_range(7), DECERR));
  endtask

  // INTERRUPTS OF A SLOT LOST TO A HEADER ERROR
  // SLVERR on the header of symbol 13 of ring 0, the last symbol of its
  // first normal-CP subframe, and DECERR on the header of the first PRACH
  // slot of ring 2, whose carrier alone has PRACH. Neither slot is
  // published, so SF_DONE0 and PRACH stay clear until the next subframe and
  // occasion. Ring 0 is restarted at the same PROD, ring 2 after a CLEAR.
  task bus_err_irq();
    tba_rx_bus_err hdr0;
    tba_rx_bus_err hdr2;
    hdr0 = add_error(0, 1, 0, SLVERR, LAST_NORMAL_SYMBOL);
    hdr2 = add_error(2, 1, 0, DECERR);
    fork
      final_checks();
    join_none
    while (env.t0 < 0) @(negedge env.ctl.clk);
    fork
      begin
        wait_error(hdr0);
        expect_reg("IRQ_STATUS SF_DONE0 after a header error on the last symbol of the subframe",
                   tba_rx_pkg::RX_REG_IRQ_STATUS, 32'd1 << tba_rx_pkg::RX_IRQ_SF_DONE0, 0);
        error_state(hdr0, 0, 0);
      end
      begin
        wait_error(hdr2);
        expect_reg("IRQ_STATUS PRACH after a header error on the first PRACH slot", tba_rx_pkg::RX_REG_IRQ_STATUS,
                   32'd1 << tba_rx_pkg::RX_IRQ_PRACH, 0);
        error_state(hdr2, 1, 0);
      end
    join
  endtask

  task wait_error(tba_rx_bus_err e);
    wait_response(e, env.tcase.run_cycles - ERROR_SPAN);
    if (e.hit == null) return;
    while (!env.sw.in_error[e.ring] && env.now() < e.hit.b_at - env.t0 + ERROR_SEEN_WAIT) @(negedge env.ctl.clk);
  endtask

  // HEADER ERROR WHILE STOPPING
  // Ring 0 is stopped just after the first data burst of a slot, and the
  // header of that slot is answered SLVERR. The header error sets ERROR
  // whatever the ring was doing, so the ring must not end STOPPED.
  task bus_err_stop();
    tba_rx_bus_err hdr;
    tba_rx_wburst  first = null;
    longint        from;
    bit [31:0]     st;
    fork
      final_checks();
    join_none
    while (env.t0 < 0) @(negedge env.ctl.clk);
    env.wait_case(s0 + 2 * SYMBOL_CYCLES);
    from = env.now();
    while (first == null) begin
      @(negedge env.ctl.clk);
      foreach (env.ddr.all_bursts[i])
        if (env.ddr.all_bursts[i].ring == 0 && !env.ddr.all_bursts[i].header && env.ddr.all_bursts[i].ant == 0 &&
            env.ddr.all_bursts[i].offset == 0 && env.ddr.all_bursts[i].aw_at - env.t0 > from)
          first = env.ddr.all_bursts[i];
    end
    hdr = add_error(0, 1, 0, SLVERR);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_CTRL), 32'd0);
    expect_ring(0, "RING_STATUS after a stop with slot in progress", tba_rx_pkg::RXR_STATUS,
                tba_rx_pkg::RXR_STOPPING);
    $display("[bus] cycle %0d: ring 0 stopped with slot %0d in progress since cycle %0d", env.now(), first.slot,
             first.aw_at - env.t0);
    wait_response(hdr, env.tcase.run_cycles - ERROR_SPAN);
    repeat (8) @(negedge env.ctl.clk);
    env.sw.read(ring_reg(0, tba_rx_pkg::RXR_STATUS), st);
    if (st[1:0] != tba_rx_pkg::RXR_ERROR) begin
      env.error($sformatf("ring 0 status %0d after an error answer to the header of the slot that was STOPPING",
                          st[1:0]));
      return;
    end
    // the consumer skips a stopped ring, so the test reads the error itself
    env.sw.found_error(0);
    error_state(hdr, 0, 0);
  endtask

  // PLACEMENT WRITES OUTSIDE THE FIELDS
  // Ring 0 is stopped before the lock and placed again with bits below 64
  // bytes and above the fields set, a base 1 MiB on, a slot stride 64 bytes
  // longer and SLOTS written as 1, which is stored as 2. Its consumer stays
  // away for four symbols, so the two-slot ring fills, then reads as usual.
  task ring_place();
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] ss;
    bit [31:0] bs;
    bit [31:0] st;
    int        tries = 0;
    env.sw.hold[0] = 1;
    while (!env.setup_done) @(negedge env.ctl.clk);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_CTRL), 32'd0);
    do begin
      env.sw.read(ring_reg(0, tba_rx_pkg::RXR_STATUS), st);
      tries++;
    end while (st[1:0] != tba_rx_pkg::RXR_STOPPED && tries < 20);
    if (st[1:0] != tba_rx_pkg::RXR_STOPPED) env.error("ring 0 not STOPPED after a stop before the lock");
    env.sw.read(ring_reg(0, tba_rx_pkg::RXR_BASE_LO), lo);
    env.sw.read(ring_reg(0, tba_rx_pkg::RXR_BASE_HI), hi);
    env.sw.read(ring_reg(0, tba_rx_pkg::RXR_SLOT_STRIDE), ss);
    env.sw.read(ring_reg(0, tba_rx_pkg::RXR_BLOCK_STRIDE), bs);
    lo = lo + 32'(BASE_MOVE);
    ss = ss + 32'd64;
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_BASE_LO), lo | 32'h2B);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_BASE_HI), 32'hA5C3_0000 | hi);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_SLOT_STRIDE), 32'h0FF0_0000 | ss | 32'h15);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_BLOCK_STRIDE), 32'h8010_0000 | bs | 32'h3F);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_SLOTS), 32'h0000_0801);
    expect_ring(0, "RING_SLOTS after a write of 2,049 (0x801)", tba_rx_pkg::RXR_SLOTS, 1024);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_SLOTS), 32'd1);
    expect_ring(0, "RING_BASE_LO", tba_rx_pkg::RXR_BASE_LO, lo);
    expect_ring(0, "RING_BASE_HI", tba_rx_pkg::RXR_BASE_HI, hi);
    expect_ring(0, "RING_SLOT_STRIDE", tba_rx_pkg::RXR_SLOT_STRIDE, ss);
    expect_ring(0, "RING_BLOCK_STRIDE", tba_rx_pkg::RXR_BLOCK_STRIDE, bs);
    expect_ring(0, "RING_SLOTS after a write of 1", tba_rx_pkg::RXR_SLOTS, 2);
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_CTRL), 32'd1);
    expect_ring(0, "RING_STATUS after the start", tba_rx_pkg::RXR_STATUS, tba_rx_pkg::RXR_RUNNING);
    $display("[bus] cycle %0d: ring 0 placed at %h, slot stride %0d, block stride %0d, 2 slots", env.now(),
             {hi[7:0], lo}, ss, bs);
    env.wait_case(s0 + 4 * SYMBOL_CYCLES);
    env.sw.hold[0] = 0;
    env.wait_case(env.tcase.run_cycles - 1000);
    begin
      bit [31:0] full;
      int n = published(0);
      env.sw.read(tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * EVT_RING_FULL), full);
      $display("[bus] ring 0: %0d slots published, ring-full counter %0d", n, full);
      if (n < 5) env.error($sformatf("ring 0: %0d slots published, the run needs five to wrap twice", n));
      if (full == 0) env.error("ring 0: its two slots never filled while the consumer was away");
    end
  endtask

  // CONS AT SLOTS
  // Ring 0 of four slots gets CONS = 4 before the lock. It never reads
  // full, so every symbol is written and PROD wraps round over slots that
  // software has not released. Software reads each slot as it is published
  // and writes CONS back in range near the end of the run.
  task ring_cons();
    int        slots;
    int        next = 0;
    int        n = 0;
    bit [31:0] prod;
    bit [31:0] full;
    env.sw.hold[0] = 1;
    while (!env.setup_done) @(negedge env.ctl.clk);
    slots = env.sw.slots[0];
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_CONS), 32'(slots));
    expect_ring(0, "RING_CONS after a write of SLOTS", tba_rx_pkg::RXR_CONS, slots);
    while (env.now() < env.tcase.run_cycles - 20000) begin
      repeat (CONS_READ_CYCLES) @(negedge env.ctl.clk);
      env.sw.read(ring_reg(0, tba_rx_pkg::RXR_PROD), prod);
      while (next != int'(prod[9:0])) begin
        env.sw.dump_slot(0, next);
        next = (next + 1) % slots;
        n++;
      end
    end
    env.sw.write(ring_reg(0, tba_rx_pkg::RXR_CONS), next);
    env.sw.hold[0] = 0;
    env.sw.read(tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * EVT_RING_FULL), full);
    $display("[bus] ring 0: %0d slots read with CONS at %0d, ring-full counter %0d", n, slots, full);
    if (n < 2 * slots + 1) env.error($sformatf("ring 0: %0d slots published with CONS at SLOTS, the run needs %0d",
                                               n, 2 * slots + 1));
  endtask
endclass
