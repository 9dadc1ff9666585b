// Register map of the receive block against the register tables of its specification
class tba_rx_reg_spec;
  string     name;
  string     access;     // RW, RO, W1C, WC, S (shadowed), P (ring placement), CMD
  bit        has_reset;
  bit [31:0] reset;
  bit [31:0] fields;     // bits that can read 1

  function new(string name, string access, bit has_reset, bit [31:0] reset, bit [31:0] fields);
    this.name = name;
    this.access = access;
    this.has_reset = has_reset;
    this.reset = reset;
    this.fields = fields;
  endfunction
endclass

class tba_rx_regs_tests;
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // MAP
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] VERSION = 12'h004;
  localparam bit [11:0] CTRL = 12'h008;
  localparam bit [11:0] STATUS = 12'h00C;
  localparam bit [11:0] IRQ_STATUS = 12'h010;
  localparam bit [11:0] IRQ_ENABLE = 12'h014;
  localparam bit [11:0] ADVANCE = 12'h018;
  localparam bit [11:0] SFN_INIT = 12'h01C;
  localparam bit [11:0] FRAME_STATUS = 12'h020;
  localparam bit [11:0] POOL_STATUS = 12'h024;
  localparam bit [11:0] TDD_PATTERN = 12'h040;
  localparam bit [11:0] UPPTS = 12'h044;
  localparam bit [11:0] METER_CTRL = 12'h048;
  localparam bit [11:0] CLIP_LEVEL = 12'h04C;
  localparam bit [11:0] CAR_BASE = 12'h080;
  localparam bit [11:0] RING_BASE = 12'h100;
  localparam bit [11:0] CNT_BASE = 12'h200;
  localparam bit [11:0] METER_BASE = 12'h280;

  localparam bit [11:0] CAR_CTRL = 12'h00;
  localparam bit [11:0] CAR_GAIN = 12'h14;
  localparam bit [11:0] RING_BASE_LO = 12'h00;
  localparam bit [11:0] RING_BASE_HI = 12'h04;
  localparam bit [11:0] RING_SLOTS = 12'h08;
  localparam bit [11:0] RING_SLOT_STRIDE = 12'h0C;
  localparam bit [11:0] RING_BLOCK_STRIDE = 12'h10;
  localparam bit [11:0] RING_PROD = 12'h14;
  localparam bit [11:0] RING_CONS = 12'h18;
  localparam bit [11:0] RING_CTRL = 12'h1C;
  localparam bit [11:0] RING_STATUS = 12'h20;
  localparam bit [11:0] RING_ERR_SLOT = 12'h24;
  localparam bit [11:0] METER_POWER_LO = 12'h0;
  localparam bit [11:0] METER_POWER_HI = 12'h4;
  localparam bit [11:0] METER_PEAK = 12'h8;
  localparam bit [11:0] METER_CLIP = 12'hC;

  localparam int N_EVENT = 11;
  localparam bit [31:0] ADVANCE_MAX = 32'd4907008;
  localparam bit [1:0] RING_STOPPED = 2'd0;
  localparam bit [1:0] RING_RUNNING = 2'd1;
  localparam bit [1:0] RING_STOPPING = 2'd2;
  localparam bit [1:0] RING_ERROR = 2'd3;
  localparam int IRQ_PULSE_ERROR = 0;
  localparam int IRQ_COMMIT = 14;
  localparam int IRQ_LOCKED = 15;

  // Run plan, case cycles after the first frame start S0
  localparam longint SHADOW_AT = 1000;
  localparam longint STRAY_PULSE_AT = 3000;
  localparam longint METER_CLEAR_AT = 4000;
  localparam longint COUNTER_AT = 6000;
  localparam longint NO_CLEAR_AT = 20000;
  localparam longint METER_READ_AT = 40000;
  localparam bit [31:0] CLIP_COMMITTED = 32'd12000;  // in the lock's commit
  localparam bit [31:0] CLIP_SHADOW = 32'd100;  // written after it
  localparam int METER_LOG2_COMMITTED = 10;  // reset value
  localparam bit [31:0] METER_LOG2_SHADOW = 32'd4;
  localparam longint SLACK = tba_rx_adc_samples::SLACK;
  localparam longint FLUSH_MOST = 200000;
  localparam int RESET_LEN = 20;

  tba_rx_env env;
  tba_rx_adc_samples samples;
  string     name;
  longint    s0;
  longint    pulse;
  int        sfn_init;
  bit        holding;  // the bus is held for this test between its accesses
  int        n_checks;
  longint    last_b_at;  // B handshake of the last strobe_write, case cycles
  tba_rx_reg_spec map[bit [11:0]];

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.samples = new(env);
    this.name = name;
    this.s0 = s0;
    build_map();
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_regs_tests t;
    if (name != "regmap") return;
    t = new(env, name, s0);
    // The first header is answered SLVERR, and the ring stays in ERROR
    // until this test restarts it
    env.ddr.err_hdr.push_back(0);
    env.sw.auto_restart = 0;
    // The setup writes wait until the map has been checked from reset
    env.bus.busy = 1;
    t.holding = 1;
    fork
      t.run();
    join_none
  endtask

  // REGISTER TABLE
  function void add(bit [11:0] addr, string name, string access, bit has_reset, bit [31:0] reset, bit [31:0] fields);
    map[addr] = new(name, access, has_reset, reset, fields);
  endfunction

  function void build_map();
    add(ID, "ID", "RO", 1, 32'h54425258, 32'hFFFFFFFF);
    add(VERSION, "VERSION", "RO", 1, 32'h00010001, 32'hFFFFFFFF);
    add(CTRL, "CTRL", "CMD", 1, 0, 32'h1);
    add(STATUS, "STATUS", "RO", 1, 0, 32'h7);
    add(IRQ_STATUS, "IRQ_STATUS", "W1C", 1, 0, 32'hFFFF);
    add(IRQ_ENABLE, "IRQ_ENABLE", "RW", 1, 0, 32'hFFFF);
    add(ADVANCE, "ADVANCE", "RW", 1, 0, 32'h7FFFFF);
    add(SFN_INIT, "SFN_INIT", "RW", 1, 0, 32'h3FF);
    add(FRAME_STATUS, "FRAME_STATUS", "RO", 1, 0, 32'h3FFF);
    add(POOL_STATUS, "POOL_STATUS", "RO", 0, 0, 32'h00FF00FF);
    add(TDD_PATTERN, "TDD_PATTERN", "S", 1, 32'h000AAAAA, 32'hFFFFF);
    add(UPPTS, "UPPTS", "S", 1, 0, 32'h3);
    add(METER_CTRL, "METER_CTRL", "S", 1, 32'd10, 32'h1F);
    add(CLIP_LEVEL, "CLIP_LEVEL", "S", 1, 32'h7FFF, 32'hFFFF);
    for (int c = 0; c < 2; c++) begin
      bit [11:0] b = CAR_BASE + 12'(64 * c);
      add(b + 12'h00, $sformatf("CAR_CTRL[%0d]", c), "S", 1, 32'h00006400, 32'h00017F01);
      add(b + 12'h04, $sformatf("CAR_CP_MASK[%0d]", c), "S", 1, 0, 32'h3FF);
      add(b + 12'h08, $sformatf("CAR_FFT_SHIFT[%0d]", c), "S", 1, 32'h352, 32'h7FF);
      add(b + 12'h0C, $sformatf("CAR_FFT_ADV[%0d]", c), "S", 1, 0, 32'h7F);
      add(b + 12'h10, $sformatf("CAR_NCO_FREQ[%0d]", c), "S", 1, 0, 32'hFFFFFFFF);
      for (int a = 0; a < 4; a++)
        add(b + CAR_GAIN + 12'(4 * a), $sformatf("CAR_GAIN[%0d][%0d]", c, a), "S", 1, 32'h8000, 32'hFFFF);
      add(b + 12'h24, $sformatf("CAR_PRACH_CTRL[%0d]", c), "S", 1, 0, 32'h03FF001F);
      add(b + 12'h28, $sformatf("CAR_PRACH_NCO[%0d]", c), "S", 1, 0, 32'hFFFFFFFF);
      add(b + 12'h2C, $sformatf("CAR_PRACH_SHIFT[%0d]", c), "S", 1, 0, 32'h7FF);
    end
    for (int r = 0; r < 4; r++) begin
      bit [11:0] b = RING_BASE + 12'(64 * r);
      add(b + RING_BASE_LO, $sformatf("RING_BASE_LO[%0d]", r), "P", 1, 0, 32'hFFFFFFC0);
      add(b + RING_BASE_HI, $sformatf("RING_BASE_HI[%0d]", r), "P", 1, 0, 32'hFF);
      add(b + RING_SLOTS, $sformatf("RING_SLOTS[%0d]", r), "P", 1, 2, 32'h7FF);
      add(b + RING_SLOT_STRIDE, $sformatf("RING_SLOT_STRIDE[%0d]", r), "P", 1, 0, 32'hFFFC0);
      add(b + RING_BLOCK_STRIDE, $sformatf("RING_BLOCK_STRIDE[%0d]", r), "P", 1, 0, 32'hFFFC0);
      add(b + RING_PROD, $sformatf("RING_PROD[%0d]", r), "RO", 1, 0, 32'h3FF);
      add(b + RING_CONS, $sformatf("RING_CONS[%0d]", r), "RW", 1, 0, 32'h3FF);
      add(b + RING_CTRL, $sformatf("RING_CTRL[%0d]", r), "CMD", 1, 0, 32'h1);
      add(b + RING_STATUS, $sformatf("RING_STATUS[%0d]", r), "RO", 1, 0, 32'h3);
      add(b + RING_ERR_SLOT, $sformatf("RING_ERR_SLOT[%0d]", r), "RO", 1, 0, 32'h3FF);
      add(b + 12'h28, $sformatf("RING_SEQ[%0d]", r), "RO", 1, 0, 32'hFFFFFFFF);
    end
    for (int e = 0; e < N_EVENT; e++) add(CNT_BASE + 12'(4 * e), $sformatf("CNT[%0d]", e), "WC", 1, 0, 32'hFFFFFFFF);
    for (int a = 0; a < 4; a++) begin
      bit [11:0] b = METER_BASE + 12'(16 * a);
      add(b + METER_POWER_LO, $sformatf("METER_POWER_LO[%0d]", a), "RO", 0, 0, 32'hFFFFFFFF);
      add(b + METER_POWER_HI, $sformatf("METER_POWER_HI[%0d]", a), "RO", 0, 0, 32'hFFFF);
      add(b + METER_PEAK, $sformatf("METER_PEAK[%0d]", a), "WC", 0, 0, 32'hFFFFFFFF);
      add(b + METER_CLIP, $sformatf("METER_CLIP[%0d]", a), "WC", 0, 0, 32'hFFFFFFFF);
    end
  endfunction

  function string name_of(bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    return map.exists(a) ? map[a].name : $sformatf("unmapped %h", addr);
  endfunction

  // Value a write leaves in a read-write register, clamps included
  function bit [31:0] stored(bit [11:0] addr, bit [31:0] data);
    if (addr == ADVANCE) return (data > ADVANCE_MAX) ? ADVANCE_MAX : data;
    if (addr == UPPTS) return (data > 2) ? 32'd2 : data;
    if (addr >= RING_BASE && addr < CNT_BASE && addr[5:0] == 6'h08)
      return (data < 2) ? 32'd2 : (data > 1024) ? 32'd1024 : data;
    return data & map[addr].fields;
  endfunction

  // BUS ACCESS
  // While the bus is held the driver's own lock is handed over for each access
  task rd(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    if (holding) env.bus.busy = 0;
    env.bus.read(addr, data, resp);
    if (holding) env.bus.busy = 1;
  endtask

  task wr(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
    longint effect;
    if (holding) env.bus.busy = 0;
    env.bus.write(addr, data, resp, effect);
    if (holding) env.bus.busy = 1;
  endtask

  // Writes the testbench model must know about
  task sw_write(bit [11:0] addr, bit [31:0] data);
    if (holding) env.bus.busy = 0;
    env.sw.write(addr, data);
    if (holding) env.bus.busy = 1;
  endtask

  task check(string what, bit [31:0] got, bit [31:0] want);
    n_checks++;
    if (got !== want) env.error($sformatf("[regs] %s reads %h, expected %h", what, got, want));
  endtask

  task expect_read(bit [11:0] addr, bit [31:0] want, string what = "");
    bit [31:0] v;
    bit [1:0]  resp;
    rd(addr, v, resp);
    n_checks++;
    if (resp != OKAY) env.error($sformatf("[regs] read of %s answered %0d", name_of(addr), resp));
    check({name_of(addr), what == "" ? "" : " ", what}, v, want);
  endtask

  task expect_write(bit [11:0] addr, bit [31:0] data, bit [1:0] want_resp);
    bit [1:0] resp;
    wr(addr, data, resp);
    n_checks++;
    if (resp != want_resp)
      env.error($sformatf("[regs] write of %h to %s (%h) answered %0d, expected %0d", data, name_of(addr), addr, resp,
                          want_resp));
  endtask

  // Read every word address and compare it with the table. want replaces
  // the reset value where an earlier step has set a register.
  task sweep(string when, bit [31:0] want[bit [11:0]]);
    int n_unmapped = 0;
    for (int w = 0; w < 1024; w++) begin
      bit [11:0] a = 12'(4 * w);
      bit [31:0] v;
      bit [1:0]  resp;
      rd(a, v, resp);
      n_checks++;
      if (!map.exists(a)) begin
        n_unmapped++;
        if (resp != SLVERR || v != 0)
          env.error($sformatf("[regs] %s: read of unmapped %h answered %0d with %h, expected SLVERR and 0", when, a,
                              resp, v));
        continue;
      end
      if (resp != OKAY) env.error($sformatf("[regs] %s: read of %s answered %0d", when, map[a].name, resp));
      if ((v & ~map[a].fields) != 0)
        env.error($sformatf("[regs] %s: %s reads %h, bits outside its fields are set", when, map[a].name, v));
      if (want.exists(a)) check({when, ": ", map[a].name}, v, want[a]);
      else if (map[a].has_reset) check({when, ": ", map[a].name}, v, map[a].reset);
    end
    $display("[regs] cycle %0d: %s: %0d registers and %0d unmapped words read", env.now(), when, map.num(),
             n_unmapped);
  endtask

  // Write through the pins with byte strobes, AW and W together
  task strobe_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    virtual tba_axil_if vif = env.bus.vif;
    bit     aw_done = 0;
    bit     w_done = 0;
    longint start = env.ctl.cycle;
    if (!holding) env.bus.lock();
    @(negedge env.ctl.clk);
    vif.awvalid <= 1'b1;
    vif.awaddr <= addr;
    vif.wvalid <= 1'b1;
    vif.wdata <= data;
    vif.wstrb <= strb;
    vif.bready <= 1'b1;
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.cycle - start > env.bus.timeout) $fatal(1, "[regs] write of %h to %h not answered", data, addr);
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (vif.bvalid && vif.bready) begin
        last_b_at = env.ctl.cycle - env.t0;
        n_checks++;
        if (vif.bresp != OKAY)
          env.error($sformatf("[regs] write of %h with strobes %b to %s answered %0d", data, strb, name_of(addr),
                              vif.bresp));
        break;
      end
      @(negedge env.ctl.clk);
      if (aw_done) vif.awvalid <= 1'b0;
      if (w_done) vif.wvalid <= 1'b0;
    end
    @(negedge env.ctl.clk);
    env.bus.idle();
    if (!holding) env.bus.busy = 0;
  endtask

  // Read through the pins with the AR handshake in case cycle h
  task pin_read(bit [11:0] addr, longint h, output bit [31:0] data, output longint ar_at);
    virtual tba_axil_if vif = env.bus.vif;
    ar_at = -1;
    env.wait_case(h);
    vif.arvalid <= 1'b1;
    vif.araddr <= addr;
    vif.rready <= 1'b1;
    forever begin
      @(posedge env.ctl.clk);
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        break;
      end
      if (vif.arvalid && vif.arready) begin
        ar_at = env.ctl.cycle - env.t0;
        @(negedge env.ctl.clk);
        vif.arvalid <= 1'b0;
      end else @(negedge env.ctl.clk);
    end
    @(negedge env.ctl.clk);
    env.bus.idle();
  endtask

  // TEST
  task run();
    foreach (env.tcase.regs[i])
      if (env.tcase.regs[i].at < 0 && env.tcase.regs[i].addr == SFN_INIT) sfn_init = env.tcase.regs[i].data[9:0];
    pulse = env.tcase.pulses[0];
    if (env.tcase.run_cycles < s0 + METER_READ_AT + 10000)
      env.error($sformatf("[regs] the case ends in cycle %0d, before the meter reads at %0d", env.tcase.run_cycles,
                          s0 + METER_READ_AT));
    while (env.t0 < 0) @(negedge env.ctl.clk);
    env.pulse.add(env.t0 + s0 + STRAY_PULSE_AT);
    // the ID read offered in the first cycle after reset
    do @(posedge env.ctl.clk); while (!(env.bus.vif.rvalid && env.bus.vif.rready));
    repeat (2) @(negedge env.ctl.clk);
    env.bus.stall_pct = 20;
    from_reset();
    env.bus.stall_pct = 0;
    holding = 0;
    env.bus.busy = 0;
    if (env.now() > pulse - 2000)
      env.error($sformatf("[regs] map checks before the setup ended in cycle %0d, the pulse is in %0d", env.now(),
                          pulse));
    locked();
    $display("[regs] cycle %0d: %0d register checks done", env.now(), n_checks);
  endtask

  // FROM RESET, BEFORE THE SETUP
  task from_reset();
    bit [31:0] none[bit [11:0]];
    bit [31:0] after[bit [11:0]];
    bit [11:0] holes[$] = '{12'h028, 12'h03C, 12'h050, 12'h07C, 12'h0B0, 12'h0BC, 12'h0F0, 12'h0FC, 12'h12C,
                            12'h13C, 12'h16C, 12'h1AC, 12'h1EC, 12'h1FC, 12'h22C, 12'h27C, 12'h2C0, 12'h400,
                            12'h800, 12'hFFC};
    bit [11:0] ro[$];
    bit [11:0] rw[$];
    bit [31:0] patterns[3] = '{32'hFFFFFFFF, 32'h5A5A5A5A, 32'hA5A5A5A5};

    sweep("after reset", none);

    // address bits [1:0] are ignored
    for (int b = 1; b < 4; b++) begin
      expect_read(ID + 12'(b), 32'h54425258, $sformatf("at byte offset %0d", b));
      expect_read(VERSION + 12'(b), 32'h00010001, $sformatf("at byte offset %0d", b));
    end
    expect_write(IRQ_ENABLE + 12'd3, 32'h0000A5A5, OKAY);
    expect_read(IRQ_ENABLE, 32'h0000A5A5, "after a write at byte offset 3");
    expect_write(IRQ_ENABLE + 12'd2, 32'h0, OKAY);

    // writes to unmapped words
    foreach (holes[i]) expect_write(holes[i], 32'hFFFFFFFF, SLVERR);

    // read-only registers
    foreach (map[a]) if (map[a].access == "RO") ro.push_back(a);
    foreach (ro[i]) begin
      expect_write(ro[i], 32'hFFFFFFFF, SLVERR);
      expect_write(ro[i], ~map[ro[i]].reset, SLVERR);
      if (map[ro[i]].has_reset) expect_read(ro[i], map[ro[i]].reset, "after writes");
    end

    // fields, reserved bits and clamps of the read-write registers, then the reset value again
    foreach (map[a]) if (map[a].access == "RW" || map[a].access == "S" || map[a].access == "P") rw.push_back(a);
    foreach (rw[i]) begin
      foreach (patterns[p]) begin
        expect_write(rw[i], patterns[p], OKAY);
        expect_read(rw[i], stored(rw[i], patterns[p]), $sformatf("after a write of %h", patterns[p]));
      end
      expect_write(rw[i], map[rw[i]].reset, OKAY);
      expect_read(rw[i], map[rw[i]].reset, "written back to its reset value");
    end
    clamps();
    strobes();

    // write-one-to-clear and write-to-clear registers hold no written data
    expect_write(IRQ_STATUS, 32'hFFFFFFFF, OKAY);
    expect_read(IRQ_STATUS, 0, "after a write of all ones");
    for (int e = 0; e < N_EVENT; e++) begin
      expect_write(CNT_BASE + 12'(4 * e), 32'hFFFFFFFE, OKAY);
      expect_read(CNT_BASE + 12'(4 * e), 0, "after a write of FFFFFFFE");
      expect_write(CNT_BASE + 12'(4 * e), 32'hFFFFFFFF, OKAY);
      expect_read(CNT_BASE + 12'(4 * e), 0, "after a write of FFFFFFFF");
    end
    for (int a = 0; a < 4; a++) begin
      expect_write(METER_BASE + 12'(16 * a) + METER_PEAK, 32'hFFFFFFFE, OKAY);
      expect_write(METER_BASE + 12'(16 * a) + METER_CLIP, 32'hFFFFFFFE, OKAY);
    end

    commands();
    rings();

    after[CTRL] = 32'h1;
    after[STATUS] = 32'h2;
    sweep("after the map writes", after);
    second_reset();

    // clip level of the lock's commit, or just before the frame start
    if (!$test$plusargs("commit_edge")) sw_write(CLIP_LEVEL, CLIP_COMMITTED);
  endtask

  // Every writable register away from its reset value and ring 2 running,
  // then a reset of RESET_LEN cycles with ID read in the first cycle after it
  task second_reset();
    bit [31:0] none[bit [11:0]];
    bit [11:0] ring2 = RING_BASE + 12'(64 * 2);
    foreach (map[a])
      if (map[a].access == "RW" || map[a].access == "S" || map[a].access == "P") begin
        expect_write(a, ~map[a].reset, OKAY);
        expect_read(a, stored(a, ~map[a].reset), "before the second reset");
      end
    expect_write(ring2 + RING_CTRL, 32'h1, OKAY);
    expect_read(ring2 + RING_STATUS, RING_RUNNING, "before the second reset");
    expect_read(CTRL, 32'h1, "before the second reset");
    env.ctl.rst_n <= 1'b0;
    repeat (RESET_LEN) @(negedge env.ctl.clk);
    env.release_and_read();
    sweep("after a second reset", none);
  endtask

  // Whole-word compare of the clamped registers
  task clamps();
    bit [31:0] advance[5] = '{ADVANCE_MAX, ADVANCE_MAX + 1, 32'h00800005, 32'h007FFFFF, 32'd12345};
    bit [31:0] uppts[5] = '{32'd1, 32'd2, 32'd3, 32'h00000100, 32'h00000101};
    bit [31:0] slots[8] = '{32'd0, 32'd1, 32'd3, 32'd1024, 32'd1025, 32'h00000800, 32'h00010005, 32'h000007FF};
    foreach (advance[i]) begin
      expect_write(ADVANCE, advance[i], OKAY);
      expect_read(ADVANCE, stored(ADVANCE, advance[i]), $sformatf("after a write of %h", advance[i]));
    end
    expect_write(ADVANCE, 0, OKAY);
    foreach (uppts[i]) begin
      expect_write(UPPTS, uppts[i], OKAY);
      expect_read(UPPTS, stored(UPPTS, uppts[i]), $sformatf("after a write of %h", uppts[i]));
    end
    expect_write(UPPTS, 0, OKAY);
    for (int r = 0; r < 4; r++) begin
      bit [11:0] a = RING_BASE + 12'(64 * r) + RING_SLOTS;
      foreach (slots[i]) begin
        expect_write(a, slots[i], OKAY);
        expect_read(a, stored(a, slots[i]), $sformatf("after a write of %h", slots[i]));
      end
      expect_write(a, 2, OKAY);
    end
  endtask

  // A byte with its strobe low keeps its value, and clamps compare the word
  // after the strobes
  task strobes();
    bit [11:0] slots = RING_BASE + RING_SLOTS;
    strobe_write(IRQ_ENABLE, 32'hFFFFFFFF, 4'b0010);
    expect_read(IRQ_ENABLE, 32'h0000FF00, "after a write of all ones with strobe 1");
    strobe_write(IRQ_ENABLE, 32'h000000AA, 4'b0001);
    expect_read(IRQ_ENABLE, 32'h0000FFAA, "after a write of AA with strobe 0");
    expect_write(IRQ_ENABLE, 0, OKAY);
    strobe_write(ADVANCE, 32'hFFFFFFFF, 4'b0001);
    expect_read(ADVANCE, 32'h000000FF, "after a write of all ones with strobe 0");
    strobe_write(ADVANCE, 32'hFFFFFFFF, 4'b0100);
    expect_read(ADVANCE, ADVANCE_MAX, "after a write of all ones with strobe 2 over FF");
    expect_write(ADVANCE, 32'h00001234, OKAY);
    strobe_write(ADVANCE, 32'h80000000, 4'b1000);
    expect_read(ADVANCE, ADVANCE_MAX, "after a write of 80 in byte 3 over 1234");
    expect_write(ADVANCE, 0, OKAY);
    strobe_write(UPPTS, 32'h00000100, 4'b0010);
    expect_read(UPPTS, 2, "after a write of 1 in byte 1");
    expect_write(UPPTS, 0, OKAY);
    strobe_write(slots, 32'h00000400, 4'b0010);
    expect_read(slots, 1024, "after a write of 4 in byte 1 over 2");
    expect_write(slots, 2, OKAY);
    strobe_write(slots, 32'h00000100, 4'b0010);
    expect_read(slots, 258, "after a write of 1 in byte 1 over 2");
    expect_write(slots, 2, OKAY);
  endtask

  // CTRL: reserved bits, relock pulse, commit request set by 1 and kept by 0
  task commands();
    bit [31:0] st;
    bit [1:0]  resp;
    bit        busy_seen = 0;
    longint    from;
    strobe_write(CTRL, 32'hFFFFFFFF, 4'b1110);
    expect_read(CTRL, 0, "after a write of all ones with strobe 0 low");
    expect_read(STATUS, 0, "after a write of CTRL with strobe 0 low");
    expect_write(CTRL, 32'hFFFFFFFC, OKAY);
    expect_read(CTRL, 0, "after a write of FFFFFFFC");
    expect_read(STATUS, 0, "after a CTRL write without command bits");
    expect_write(CTRL, 32'h2, OKAY);
    from = env.now();
    expect_read(CTRL, 0, "after a relock");
    do begin
      rd(STATUS, st, resp);
      if (st[2]) busy_seen = 1;
      if (st[1:0] != 0) env.error($sformatf("[regs] STATUS %h during the relock flush before any lock", st));
      repeat (20) @(negedge env.ctl.clk);
    end while (st[2] && env.now() < from + FLUSH_MOST);
    n_checks++;
    if (st[2]) env.error("[regs] STATUS flush busy still set 200,000 cycles after a relock");
    $display("[regs] cycle %0d: relock flush before the lock over, flush busy %0s", env.now(),
             busy_seen ? "read high" : "never read high");
    expect_write(CTRL, 32'hFFFFFFFD, OKAY);
    expect_read(CTRL, 1, "after a commit request");
    expect_read(STATUS, 2, "with a commit request pending");
    expect_write(CTRL, 0, OKAY);
    expect_read(CTRL, 1, "after a write of 0 with a request pending");
  endtask

  // Ring CLEAR, RUN level and placement gating on every ring while unlocked
  task rings();
    bit [31:0] st;
    bit [1:0]  resp;
    for (int r = 0; r < 4; r++) begin
      bit [11:0] b = RING_BASE + 12'(64 * r);
      expect_write(b + RING_CONS, 32'hFFFFF2A5, OKAY);
      expect_read(b + RING_CONS, 32'h2A5, "after a write of FFFFF2A5");
      strobe_write(b + RING_CTRL, 32'hFFFFFFFF, 4'b1110);
      expect_read(b + RING_CTRL, 0, "after a write of all ones with strobe 0 low");
      expect_read(b + RING_STATUS, RING_STOPPED, "after a write of RING_CTRL with strobe 0 low");
      expect_read(b + RING_CONS, 32'h2A5, "after a write of RING_CTRL with strobe 0 low");
      expect_write(b + RING_CTRL, 32'hFFFFFFFE, OKAY);
      expect_read(b + RING_CTRL, 0, "after CLEAR with every other bit but RUN");
      expect_read(b + RING_CONS, 0, "after CLEAR");
      expect_read(b + RING_PROD, 0, "after CLEAR");
      expect_read(b + RING_STATUS, RING_STOPPED, "after CLEAR");
    end
    begin
      bit [11:0] b = RING_BASE + 12'(64 * 3);
      bit [11:0] place[5] = '{RING_BASE_LO, RING_BASE_HI, RING_SLOTS, RING_SLOT_STRIDE, RING_BLOCK_STRIDE};
      bit [31:0] other[5] = '{32'h00001000, 32'h3, 32'd7, 32'h4000, 32'h1000};
      bit [31:0] reset[5] = '{32'h0, 32'h0, 32'd2, 32'h0, 32'h0};
      expect_write(b + RING_CTRL, 32'h1, OKAY);
      expect_read(b + RING_CTRL, 1, "after RUN");
      expect_read(b + RING_STATUS, RING_RUNNING, "after RUN");
      foreach (place[i]) expect_write(b + place[i], other[i], OKAY);
      foreach (place[i]) expect_read(b + place[i], reset[i], "after a write while RUNNING");
      expect_write(b + RING_CONS, 32'h5, OKAY);
      expect_write(b + RING_CTRL, 32'h3, OKAY);
      expect_read(b + RING_CONS, 32'h5, "after CLEAR while RUNNING");
      expect_read(b + RING_CTRL, 1, "after CLEAR and RUN while RUNNING");
      expect_write(b + RING_CTRL, 32'h0, OKAY);
      for (int i = 0; i < 20; i++) begin
        rd(b + RING_STATUS, st, resp);
        if (st != RING_STOPPING) break;
      end
      check("RING_STATUS[3] after a stop with no slot in progress", st, RING_STOPPED);
      expect_read(b + RING_CTRL, 0, "after a stop");
      foreach (place[i]) begin
        expect_write(b + place[i], other[i], OKAY);
        expect_read(b + place[i], other[i], "after a write while STOPPED");
        expect_write(b + place[i], reset[i], OKAY);
      end
      expect_write(b + RING_CTRL, 32'h2, OKAY);
      expect_read(b + RING_CONS, 0, "after CLEAR while STOPPED");
    end
  endtask

  // WHILE LOCKED
  task locked();
    bit [31:0] v;
    bit [31:0] car1 = 32'h00006401;  // carrier 1 enabled at 100 RBs, in the shadow only
    longint    cleared[4];
    longint    kept[4];
    int        n_telling = 0;

    env.wait_case(pulse - 200);
    expect_read(STATUS, 32'h2, "before the pulse");
    expect_read(IRQ_STATUS, 0, "before the pulse");
    env.wait_case(pulse + 200);
    expect_read(STATUS, 32'h3, "after the locking pulse");
    expect_read(IRQ_STATUS, 32'(1) << IRQ_LOCKED, "after the locking pulse");
    if ($test$plusargs("commit_edge")) commit_edge();

    // shadow writes after the commit, read back as written
    env.wait_case(s0 + SHADOW_AT);
    expect_read(FRAME_STATUS, 32'(sfn_init), "in subframe 0 of the first frame");
    sw_write(CLIP_LEVEL, CLIP_SHADOW);
    sw_write(METER_CTRL, METER_LOG2_SHADOW);
    sw_write(CAR_BASE + 12'h40 + CAR_CTRL, car1);
    sw_write(SFN_INIT, 32'(sfn_init) ^ 32'h155);
    sw_write(ADVANCE, 32'd1000);
    expect_read(CLIP_LEVEL, CLIP_SHADOW, "after a write while locked");
    expect_read(METER_CTRL, METER_LOG2_SHADOW, "after a write while locked");
    expect_read(CAR_BASE + 12'h40 + CAR_CTRL, car1, "after a write while locked");
    expect_read(SFN_INIT, 32'(sfn_init) ^ 32'h155, "after a write while locked");
    expect_read(ADVANCE, 32'd1000, "after a write while locked");

    env.wait_case(s0 + METER_CLEAR_AT);
    for (int a = 0; a < 4; a++) begin
      sw_write(METER_BASE + 12'(16 * a) + METER_PEAK, 32'd1);
      cleared[a] = env.now();
      sw_write(METER_BASE + 12'(16 * a) + METER_CLIP, 32'd1);
    end

    // the stray pulse of the case counts one pulse error
    env.wait_case(s0 + COUNTER_AT);
    expect_read(FRAME_STATUS, 32'(sfn_init), "after SFN_INIT and ADVANCE writes while locked");
    expect_read(CNT_BASE, 1, "after one stray pulse");
    sw_write(CNT_BASE, 32'hFFFFFFFE);
    expect_read(CNT_BASE, 1, "after a write with bit 0 clear");
    strobe_write(CNT_BASE, 32'hFFFFFFFF, 4'b1110);
    expect_read(CNT_BASE, 1, "after a write of all ones with strobe 0 low");
    sw_write(CNT_BASE, 32'h1);
    expect_read(CNT_BASE, 0, "after a write of 1");
    irq_clear();
    env.clear_counters();

    // peak and clip count writes with bit 0 clear
    env.wait_case(s0 + NO_CLEAR_AT);
    for (int a = 0; a < 4; a++) begin
      sw_write(METER_BASE + 12'(16 * a) + METER_PEAK, 32'hFFFFFFFE);
      kept[a] = env.now();
      sw_write(METER_BASE + 12'(16 * a) + METER_CLIP, 32'hFFFFFFFE);
    end

    env.wait_case(s0 + METER_READ_AT);
    for (int a = 0; a < 4; a++) meter_check(a, cleared[a], kept[a], n_telling);
    n_checks++;
    if (n_telling == 0)
      env.error("[regs] on no antenna does the peak before the writes with bit 0 clear exceed every later sample");
    expect_read(CLIP_LEVEL, CLIP_SHADOW, "at the end");
    expect_read(METER_CTRL, METER_LOG2_SHADOW, "at the end");
    ring_error();
  endtask

  // Ring 0 in ERROR after its first header: RUN reads 0, and BASE is taken
  // before the restart, so the next slot goes to the new place
  task ring_error();
    bit [11:0] b = RING_BASE;
    bit [31:0] lo = env.sw.base[0][31:0] ^ 32'h00100000;
    bit [31:0] hi = 32'(env.sw.base[0][39:32] ^ 8'h10);
    longint    limit = env.tcase.run_cycles - 20000;
    while (!env.sw.in_error[0] && env.now() < limit) @(negedge env.ctl.clk);
    n_checks++;
    if (!env.sw.in_error[0]) begin
      env.error($sformatf("[regs] ring 0 not in ERROR by cycle %0d", limit));
      return;
    end
    expect_read(b + RING_STATUS, RING_ERROR, "after a header error");
    expect_read(b + RING_CTRL, 0, "after a header error");
    expect_read(b + RING_ERR_SLOT, 0, "after an error on the header of slot 0");
    expect_read(b + RING_PROD, 0, "after an error on the header of slot 0");
    sw_write(b + RING_BASE_LO, lo);
    sw_write(b + RING_BASE_HI, hi);
    expect_read(b + RING_BASE_LO, lo, "after a write in ERROR");
    expect_read(b + RING_BASE_HI, hi, "after a write in ERROR");
    sw_write(b + RING_CTRL, 32'h1);
    expect_read(b + RING_STATUS, RING_RUNNING, "after the restart");
    $display("[regs] cycle %0d: ring 0 moved to %h while in ERROR and restarted", env.now(), {hi[7:0], lo});
  endtask

  // The bank is copied 16 cycles ahead of the frame start S0. A request
  // pending and a shadow write answered by S0 - 17 are served at S0, and
  // either outcome is allowed in the 16 cycles after that. COMMIT_REQ
  // therefore reads 1 up to S0 - 17 and 0 from S0 + 1, and the commit
  // interrupt is clear up to S0 - 17 and set from S0 + 1. A read returns the
  // value of the cycle after its AR handshake.
  //
  // The clip level is answered at S0 - 17 or before, so the frame bank of
  // the first frame holds it.
  task commit_edge();
    bit [11:0] addr[5] = '{CTRL, STATUS, IRQ_STATUS, CTRL, STATUS};
    longint    at = s0 - 40;
    env.wait_case(s0 - 400);
    env.bus.lock();
    holding = 1;
    foreach (addr[i]) begin
      bit [31:0] v;
      longint    ar_at;
      longint    c;
      bit        pending;
      if (i == 3) begin
        env.wait_case(s0 - 22);
        strobe_write(CLIP_LEVEL, CLIP_COMMITTED, 4'hF);
        n_checks++;
        if (last_b_at > s0 - 17)
          env.error($sformatf("[regs] CLIP_LEVEL write aimed at cycle %0d or before was answered in %0d", s0 - 17,
                              last_b_at));
        $display("[regs] cycle %0d: CLIP_LEVEL %0d written, %0d cycles before the frame start", last_b_at,
                 CLIP_COMMITTED, s0 - last_b_at);
        at = s0;
      end
      pin_read(addr[i], at, v, ar_at);
      c = ar_at + 1;
      n_checks++;
      if (ar_at != at) env.error($sformatf("[regs] %s read aimed at cycle %0d was taken in %0d", name_of(addr[i]), at,
                                           ar_at));
      pending = c <= s0 - 17;
      if (c > s0 - 17 && c <= s0) $display("[regs] %s in cycle %0d, inside the commit window: %h", name_of(addr[i]), c, v);
      else
        case (addr[i])
          CTRL: check($sformatf("CTRL in cycle %0d (S0 %0d)", c, s0), v, 32'(pending));
          STATUS: check($sformatf("STATUS in cycle %0d (S0 %0d)", c, s0), v, pending ? 32'h3 : 32'h1);
          IRQ_STATUS:
          check($sformatf("IRQ_STATUS in cycle %0d (S0 %0d)", c, s0), v,
                (32'(1) << IRQ_LOCKED) | (pending ? 32'h0 : 32'(1) << IRQ_COMMIT));
          default: ;
        endcase
      at = ar_at + 4;
    end
    holding = 0;
    env.bus.busy = 0;
  endtask

  // IRQ_STATUS clears exactly the bits written as 1; o_irq follows the enables
  task irq_clear();
    bit [31:0] set = (32'(1) << IRQ_LOCKED) | (32'(1) << IRQ_COMMIT) | (32'(1) << IRQ_PULSE_ERROR);
    expect_read(IRQ_STATUS, set, "after the lock, the commit and a pulse error");
    expect_irq(1, "with IRQ_ENABLE all ones");
    sw_write(IRQ_STATUS, 32'(1) << IRQ_COMMIT);
    set[IRQ_COMMIT] = 0;
    expect_read(IRQ_STATUS, set, "after a write of the COMMIT bit");
    sw_write(IRQ_STATUS, 0);
    expect_read(IRQ_STATUS, set, "after a write of 0");
    sw_write(IRQ_STATUS, 32'hFFFF0000);
    expect_read(IRQ_STATUS, set, "after a write of FFFF0000");
    sw_write(IRQ_ENABLE, 32'(1) << IRQ_COMMIT);
    expect_irq(0, "with only the cleared COMMIT bit enabled");
    sw_write(IRQ_ENABLE, 32'(1) << IRQ_LOCKED);
    expect_irq(1, "with only the LOCKED bit enabled");
    sw_write(IRQ_STATUS, 32'(1) << IRQ_PULSE_ERROR);
    set[IRQ_PULSE_ERROR] = 0;
    expect_read(IRQ_STATUS, set, "after a write of the pulse error bit");
    expect_irq(1, "with LOCKED set and enabled");
    strobe_write(IRQ_STATUS, 32'hFFFFFFFF, 4'b1101);
    expect_read(IRQ_STATUS, set, "after a write of all ones with strobe 1 low");
    strobe_write(IRQ_STATUS, 32'(1) << IRQ_LOCKED, 4'b0010);
    expect_read(IRQ_STATUS, 0, "after a write of the LOCKED bit");
    expect_irq(0, "with IRQ_STATUS clear");
  endtask

  task expect_irq(bit want, string what);
    repeat (2) @(negedge env.ctl.clk);
    n_checks++;
    if (env.ctl.irq !== want) env.error($sformatf("[regs] o_irq is %b %s, expected %b", env.ctl.irq, what, want));
  endtask

  // METERS UNDER THE COMMITTED BANK
  // Peak and clip count since the clear, the clip level of the commit and
  // not the shadow; power over the committed window of 2^10 samples. An
  // antenna whose peak came before the writes with bit 0 clear (kept_at)
  // shows that they did not clear it.
  task meter_check(int a, longint clear_at, longint kept_at, inout int n_telling);
    bit [11:0] b = METER_BASE + 12'(16 * a);
    bit [31:0] peak;
    bit [31:0] clip;
    bit [31:0] hi;
    bit [31:0] lo;
    bit [31:0] again;
    bit [1:0]  resp;
    longint    peak_at;
    longint    clip_at;
    longint    power_at;
    longint unsigned peak_lo = 0;
    longint unsigned peak_hi = 0;
    int        clip_lo = 0;
    int        clip_hi = 0;
    int        clip_shadow = 0;
    longint unsigned power;
    longint    window = longint'(1) << METER_LOG2_COMMITTED;
    int        found = -1;
    longint unsigned peak_before = 0;
    longint unsigned peak_after = 0;

    rd(b + METER_PEAK, peak, resp);
    peak_at = env.bus.last_ar - env.t0;
    rd(b + METER_CLIP, clip, resp);
    clip_at = env.bus.last_ar - env.t0;
    for (longint k = samples.line_at(clear_at) - SLACK; k <= samples.line_at(peak_at) + SLACK; k++) begin
      bit inner = k >= samples.line_at(clear_at) + SLACK && k <= samples.line_at(peak_at) - SLACK;
      if (samples.mag2(k, a) > peak_hi) peak_hi = samples.mag2(k, a);
      if (inner && samples.mag2(k, a) > peak_lo) peak_lo = samples.mag2(k, a);
      if (k >= samples.line_at(clear_at) + SLACK && k <= samples.line_at(kept_at) - SLACK && samples.mag2(k, a) > peak_before) peak_before = samples.mag2(k, a);
      if (k >= samples.line_at(kept_at) - SLACK && samples.mag2(k, a) > peak_after) peak_after = samples.mag2(k, a);
    end
    if (peak_before > peak_after) n_telling++;
    for (longint k = samples.line_at(clear_at) - SLACK; k <= samples.line_at(clip_at) + SLACK; k++) begin
      bit inner = k >= samples.line_at(clear_at) + SLACK && k <= samples.line_at(clip_at) - SLACK;
      if (samples.clips(k, a, longint'(CLIP_COMMITTED))) begin
        clip_hi++;
        if (inner) clip_lo++;
      end
      if (inner && samples.clips(k, a, longint'(CLIP_SHADOW))) clip_shadow++;
    end
    n_checks += 2;
    if (peak < peak_lo || peak > peak_hi)
      env.error($sformatf("[regs] antenna %0d peak %0d, the samples since the clear give %0d to %0d", a, peak, peak_lo,
                          peak_hi));
    if (clip < clip_lo || clip > clip_hi)
      env.error($sformatf("[regs] antenna %0d clip count %0d, the committed level %0d gives %0d to %0d (the shadow %0d about %0d)",
                          a, clip, CLIP_COMMITTED, clip_lo, clip_hi, CLIP_SHADOW, clip_shadow));
    if (clip_lo == 0 || clip_lo == clip_shadow)
      env.error($sformatf("[regs] antenna %0d: the samples do not tell the committed clip level from the shadow", a));
    $display("[regs] antenna %0d: peak %0d (%0d to %0d, %0s), clip count %0d (%0d to %0d, %0d at the shadow level)", a,
             peak, peak_lo, peak_hi, peak_before > peak_after ? "reached before the writes with bit 0 clear" : "reached after them",
             clip, clip_lo, clip_hi, clip_shadow);

    rd(b + METER_POWER_HI, hi, resp);
    forever begin
      rd(b + METER_POWER_LO, lo, resp);
      power_at = env.bus.last_ar - env.t0;
      rd(b + METER_POWER_HI, again, resp);
      if (again == hi) break;
      hi = again;
    end
    n_checks++;
    if (hi[31:16] != 0) env.error($sformatf("[regs] antenna %0d METER_POWER_HI %h has bits above 15", a, hi));
    power = {hi[15:0], lo};
    found = samples.power_window_end(a, power_at, METER_LOG2_COMMITTED, power);
    if (found < 0)
      env.error($sformatf("[regs] antenna %0d power %0d matches no window of %0d samples ending %0d to %0d samples before the read",
                          a, power, window, -SLACK, window + SLACK));
    else
      $display("[regs] antenna %0d: power %0d, the window of %0d samples that ends %0d samples before the read", a,
               power, window, found);
  endtask
endclass
