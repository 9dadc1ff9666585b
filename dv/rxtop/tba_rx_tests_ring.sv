class tba_rx_ring_tests;
  localparam longint SYMBOL_CYCLES = 16 * 2192;
  localparam bit [11:0] RING_REGS = 12'h100;
  localparam int RING = 0;
  localparam longint STOP_SETTLE = 1000;  // header response to STOPPED, most
  localparam longint STOPPED_SPAN = 5 * SYMBOL_CYCLES / 2;

  tba_rx_env env;
  string     name;
  longint    s0;

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.name = name;
    this.s0 = s0;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_ring_tests t;
    if (name != "ring_stop") return;
    t = new(env, name, s0);
    fork
      t.stop_clear();
    join_none
  endtask

  function bit [11:0] ring_reg(bit [11:0] offset);
    return RING_REGS + 12'(64 * RING) + offset;
  endfunction

  task read_ring(bit [11:0] offset, output bit [31:0] v);
    env.sw.read(ring_reg(offset), v);
  endtask

  task expect_ring(string what, bit [11:0] offset, bit [31:0] want);
    bit [31:0] v;
    read_ring(offset, v);
    if (v != want) env.error($sformatf("ring %0d %s reads %0d, expected %0d", RING, what, v, want));
  endtask

  // First data burst of the ring accepted after case cycle from
  task wait_data_burst(longint from, output tba_rx_wburst w);
    w = null;
    while (w == null) begin
      @(negedge env.ctl.clk);
      foreach (env.ddr.all_bursts[i])
        if (env.ddr.all_bursts[i].ring == RING && !env.ddr.all_bursts[i].header &&
            env.ddr.all_bursts[i].aw_at - env.t0 > from)
          w = env.ddr.all_bursts[i];
    end
  endtask

  function tba_rx_slot_trace trace_of(tba_rx_wburst w);
    foreach (env.ddr.closed[k])
      foreach (env.ddr.closed[k].data[d])
        if (env.ddr.closed[k].data[d] == w) return env.ddr.closed[k];
    return null;
  endfunction

  // STOP, PLACEMENT, CLEAR AND RESTART
  // Ring 0 takes placement writes while RUNNING and must ignore them. It is
  // then stopped just after a slot's first data burst, so the slot completes
  // while the ring reads STOPPING. While STOPPED the ring takes the SLOTS
  // limits, software reads every published slot and clears the indices, and
  // after two and a half symbol times it runs again from slot 0 with the
  // sequence number carried on.
  task stop_clear();
    bit [31:0] placed[5];
    bit [11:0] offsets[5] = '{tba_rx_pkg::RXR_BASE_LO, tba_rx_pkg::RXR_BASE_HI, tba_rx_pkg::RXR_SLOTS,
                              tba_rx_pkg::RXR_SLOT_STRIDE, tba_rx_pkg::RXR_BLOCK_STRIDE};
    bit [31:0] other[5];
    tba_rx_wburst first;
    tba_rx_slot_trace cut;
    longint stop_at;
    longint stopped_at = -1;
    longint restart_at;
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] seq;
    bit [31:0] prod;
    bit seen_stopping = 0;
    while (env.t0 < 0) @(negedge env.ctl.clk);

    // placement writes while RUNNING
    env.wait_case(s0 + SYMBOL_CYCLES / 2);
    expect_ring("RING_STATUS before the stop", tba_rx_pkg::RXR_STATUS, tba_rx_pkg::RXR_RUNNING);
    foreach (offsets[i]) read_ring(offsets[i], placed[i]);
    if (placed[0] != env.sw.base[RING][31:0] || placed[1] != 32'(env.sw.base[RING][39:32]) ||
        placed[2] != 32'(env.sw.slots[RING]) || placed[3] != 32'(env.sw.slot_stride[RING]) ||
        placed[4] != 32'(env.sw.block_stride[RING]))
      env.error($sformatf("ring %0d placement reads %h %h %0d %0d %0d, software wrote %h %0d %0d %0d", RING,
                          placed[1], placed[0], placed[2], placed[3], placed[4], env.sw.base[RING],
                          env.sw.slots[RING], env.sw.slot_stride[RING], env.sw.block_stride[RING]));
    other = '{placed[0] ^ 32'h40, placed[1] ^ 32'h1, 32'd1, placed[3] + 32'h40, placed[4] + 32'h40};
    foreach (offsets[i]) env.sw.write(ring_reg(offsets[i]), other[i]);
    foreach (offsets[i]) expect_ring($sformatf("placement word %0d after a write while RUNNING", i), offsets[i],
                                     placed[i]);

    // stop with a slot in progress
    wait_data_burst(env.now(), first);
    env.sw.hold[RING] = 1;
    env.sw.write(ring_reg(tba_rx_pkg::RXR_CTRL), 32'd0);
    stop_at = env.sw.run_at[RING][$];
    $display("[ring] cycle %0d: ring %0d stopped by software, its slot %0d has a data burst out since cycle %0d",
             stop_at, RING, first.slot, first.aw_at - env.t0);
    while (stopped_at < 0 && env.now() < stop_at + 2 * SYMBOL_CYCLES) begin
      longint read_at;
      read_ring(tba_rx_pkg::RXR_STATUS, st);
      read_at = env.sw.bus.last_ar - env.t0;
      cut = trace_of(first);
      case (st[1:0])
        tba_rx_pkg::RXR_STOPPING: begin
          seen_stopping = 1;
          if (cut != null && read_at > cut.closed_at - env.t0 + STOP_SETTLE)
            env.error($sformatf("ring %0d STOPPING in cycle %0d, its last header was answered in cycle %0d", RING,
                                read_at, cut.closed_at - env.t0));
        end
        tba_rx_pkg::RXR_STOPPED: begin
          stopped_at = read_at;
          if (cut == null || read_at < cut.closed_at - env.t0)
            env.error($sformatf("ring %0d STOPPED in cycle %0d before the slot in progress was published", RING,
                                read_at));
        end
        default: env.error($sformatf("ring %0d status %0d in cycle %0d after the stop", RING, st[1:0], read_at));
      endcase
    end
    if (stopped_at < 0) begin
      env.error($sformatf("ring %0d not STOPPED two symbol times after the stop", RING));
      return;
    end
    if (!seen_stopping && cut.closed_at - env.t0 > stop_at + 8)
      env.error($sformatf("ring %0d never read STOPPING, its slot %0d was published in cycle %0d after the stop in %0d",
                          RING, cut.slot, cut.closed_at - env.t0, stop_at));
    $display("[ring] ring %0d: STOPPING %0s, header of slot %0d answered in cycle %0d, STOPPED read in cycle %0d", RING,
             seen_stopping ? "read" : "not read", cut.slot, cut.closed_at - env.t0, stopped_at);
    if (cut.header.resp != 2'b00)
      env.error($sformatf("ring %0d: the slot in progress got header response %0d", RING, cut.header.resp));
    expect_ring("RING_PROD once STOPPED", tba_rx_pkg::RXR_PROD, 32'((cut.slot + 1) % env.sw.slots[RING]));

    // SLOTS limits while STOPPED
    env.sw.write(ring_reg(tba_rx_pkg::RXR_SLOTS), 32'd1);
    expect_ring("RING_SLOTS after a write of 1", tba_rx_pkg::RXR_SLOTS, 32'd2);
    env.sw.write(ring_reg(tba_rx_pkg::RXR_SLOTS), 32'd2000);
    expect_ring("RING_SLOTS after a write of 2,000", tba_rx_pkg::RXR_SLOTS, 32'd1024);
    env.sw.write(ring_reg(tba_rx_pkg::RXR_SLOTS), placed[2]);
    expect_ring("RING_SLOTS written back", tba_rx_pkg::RXR_SLOTS, placed[2]);

    // software reads what was published, then clears the indices
    read_ring(tba_rx_pkg::RXR_SEQ, seq);
    read_ring(tba_rx_pkg::RXR_PROD, prod);
    while (env.sw.cons[RING] != int'(prod[9:0])) begin
      env.sw.dump_slot(RING, env.sw.cons[RING]);
      env.sw.cons[RING] = (env.sw.cons[RING] + 1) % env.sw.slots[RING];
    end
    env.sw.write(ring_reg(tba_rx_pkg::RXR_CONS), env.sw.cons[RING]);
    env.sw.write(ring_reg(tba_rx_pkg::RXR_CTRL), 32'd2);
    expect_ring("RING_PROD after CLEAR", tba_rx_pkg::RXR_PROD, 0);
    expect_ring("RING_CONS after CLEAR", tba_rx_pkg::RXR_CONS, 0);
    expect_ring("RING_ERR_SLOT after CLEAR", tba_rx_pkg::RXR_ERR_SLOT, 0);
    expect_ring("RING_SEQ after CLEAR", tba_rx_pkg::RXR_SEQ, seq);
    expect_ring("RING_STATUS after CLEAR", tba_rx_pkg::RXR_STATUS, tba_rx_pkg::RXR_STOPPED);
    $display("[ring] cycle %0d: ring %0d cleared at sequence number %0d", env.now(), RING, seq);

    // restart
    env.wait_case(stop_at + STOPPED_SPAN);
    env.sw.write(ring_reg(tba_rx_pkg::RXR_CTRL), 32'd1);
    restart_at = env.now();
    env.sw.hold[RING] = 0;
    expect_ring("RING_STATUS after the restart", tba_rx_pkg::RXR_STATUS, tba_rx_pkg::RXR_RUNNING);

    // the port while the ring was stopped, and the first slot after it
    env.wait_case(env.tcase.run_cycles - 1000);
    begin
      tba_rx_slot_trace next = null;
      foreach (env.ddr.all_bursts[i])
        if (env.ddr.all_bursts[i].ring == RING && env.ddr.all_bursts[i].aw_at - env.t0 > stopped_at &&
            env.ddr.all_bursts[i].aw_at - env.t0 <= restart_at)
          env.error($sformatf("ring %0d: burst %h accepted in cycle %0d while STOPPED", RING,
                              env.ddr.all_bursts[i].addr, env.ddr.all_bursts[i].aw_at - env.t0));
      foreach (env.ddr.closed[k])
        if (next == null && env.ddr.closed[k].ring == RING && env.ddr.closed[k].closed_at - env.t0 > restart_at)
          next = env.ddr.closed[k];
      if (next == null) env.error($sformatf("ring %0d: no slot published after the restart", RING));
      else if (next.slot != 0 || next.hdr[3] != seq)
        env.error($sformatf("ring %0d: first slot after the restart at index %0d sequence number %0d, expected 0 and %0d",
                            RING, next.slot, next.hdr[3], seq));
      else $display("[ring] ring %0d: first slot after the restart at index 0, sequence number %0d", RING, seq);
    end
  endtask
endclass
