// Register map of the downlink block checked at the top level against the register tables.
class tba_regmap_tests;
  // Values typed from the register map and the timing tables of the specification
  localparam bit [31:0] BLOCK_ID = 32'h5442_4131;
  localparam bit [31:0] VERSION = 32'h0001_0001;
  localparam int unsigned ADVANCE_MAX = 4_849_123;
  localparam longint FRAME_CYC = 4_915_200;
  localparam longint L_OUT = 509;
  localparam longint LOOKAHEAD = 65_536;
  localparam longint FLUSH_DRAIN = 1024;
  localparam int IRQ_PULSE_ERR = 6;
  localparam int IRQ_SAT_DAC = 12;
  localparam int IRQ_COMMIT = 13;
  localparam int IRQ_LOCKED = 14;
  localparam bit [11:0] CNT_PULSE_ERR = 12'h198;
  localparam bit [11:0] CNT_SAT_DAC = 12'h1B0;
  localparam int NONE = 1000;  // no timed write
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  typedef enum int {
    K_RW,     // read-write under the field mask
    K_ADV,    // ADVANCE, stored as ADVANCE_MAX above it
    K_RCTRL,  // RING_CTRL: enable level, abort reads 0
    K_CTRL,
    K_W1C,
    K_WC,     // event counters and meter clears
    K_RO,     // read-only with a value known while unlocked
    K_TIME    // read-only, any value before the lock
  } kind_e;

  typedef struct {
    bit [11:0]   addr;
    string       name;
    kind_e       kind;
    bit [31:0]   mask;
    bit [31:0]   reset;
    bit          reset_known;
    int unsigned lo;  // stated range of the field, when it has one
    int unsigned hi;
  } reg_t;

  tba_env             env;
  virtual tba_axil_if vif;
  virtual tba_ctl_if  ctl;
  reg_t               map[$];
  bit [31:0]          val[int];  // expected read value by address
  int                 n_checks;

  function new(tba_env env);
    this.env = env;
    vif = env.bus.vif;
    ctl = env.ctl;
  endfunction

  task run(string name);
    build_map();
    case (name)
      "regmap": map_checks();
      "regmap_commit": commit_checks();
      default: env.error({"unknown register map test ", name});
    endcase
    $display("[regmap] %0d checks", n_checks);
    env.summary(name);
  endtask

  // MAP
  function void add(bit [11:0] addr, string name, kind_e kind, bit [31:0] mask, bit [31:0] reset,
                    bit reset_known = 1, int unsigned lo = 0, int unsigned hi = 0);
    reg_t r;
    r.addr = addr;
    r.name = name;
    r.kind = kind;
    r.mask = mask;
    r.reset = reset;
    r.reset_known = reset_known;
    r.lo = lo;
    r.hi = hi;
    map.push_back(r);
  endfunction

  function void build_map();
    map.delete();
    add(12'h000, "ID", K_RO, '1, BLOCK_ID);
    add(12'h004, "VERSION", K_RO, '1, VERSION);
    add(12'h008, "CTRL", K_CTRL, 32'h3, 0);
    add(12'h00C, "STATUS", K_RO, 32'h7, 0);
    add(12'h010, "IRQ_STATUS", K_W1C, 32'h1_FFFF, 0);
    add(12'h014, "IRQ_ENABLE", K_RW, 32'h1_FFFF, 0);
    add(12'h018, "ADVANCE", K_ADV, 32'h7F_FFFF, 0);
    add(12'h01C, "DESC_LEAD", K_RW, 32'h1_FFFF, 16384);
    add(12'h020, "SFN_INIT", K_RW, 32'h3FF, 0);
    add(12'h024, "TIME", K_TIME, '1, 0, 0);
    add(12'h028, "FRAME_STATUS", K_RO, 32'h3FFF, 0);
    add(12'h040, "TDD_PATTERN", K_RW, 32'hF_FFFF, 0);
    add(12'h044, "DWPTS_NORM", K_RW, 32'h7FFF, 6592);
    add(12'h048, "DWPTS_EXT", K_RW, 32'h7FFF, 7680);
    add(12'h04C, "CFR_CTRL", K_RW, 32'h3, 3);
    add(12'h050, "CFR_THRESH0", K_RW, 32'hFFFF, 32'h7FFF);
    add(12'h054, "CFR_THRESH1", K_RW, 32'hFFFF, 32'h7FFF);
    add(12'h058, "CFR_PULSE_LEN", K_RW, 32'h7F, 1, 1, 1, 64);
    add(12'h05C, "METER_CTRL", K_RW, 32'h1F, 10);
    add(12'h060, "ANT_DELAY", K_RW, 32'h3F3F_3F3F, 0);
    add(12'h064, "CLIP_LEVEL", K_RW, 32'hFFFF, 32'h7FFF);
    for (int c = 0; c < 2; c++) begin
      bit [11:0] b = 12'h080 + 12'(32'h40 * c);
      add(b + 12'h00, $sformatf("CAR%0d_CTRL", c), K_RW, 32'h7F01, 32'h6400);
      add(b + 12'h04, $sformatf("CAR%0d_CP_MASK", c), K_RW, 32'h3FF, 0);
      add(b + 12'h08, $sformatf("CAR%0d_FFT_SHIFT", c), K_RW, 32'h7FF, 32'h2AD);
      add(b + 12'h0C, $sformatf("CAR%0d_WIN_LEN", c), K_RW, 32'h7F, 0, 1, 0, 64);
      add(b + 12'h10, $sformatf("CAR%0d_NCO_FREQ", c), K_RW, '1, 0);
      for (int a = 0; a < 4; a++)
        add(b + 12'h14 + 12'(4 * a), $sformatf("CAR%0d_GAIN%0d", c, a), K_RW, 32'hFFFF, 32'h8000);
    end
    for (int c = 0; c < 2; c++) begin
      bit [11:0] b = 12'h100 + 12'(32'h20 * c);
      add(b + 12'h00, $sformatf("RING%0d_BASE_LO", c), K_RW, 32'hFFFF_FFC0, 0);
      add(b + 12'h04, $sformatf("RING%0d_BASE_HI", c), K_RW, 32'hFF, 0);
      add(b + 12'h08, $sformatf("RING%0d_SIZE", c), K_RW, 32'h7FF, 0, 1, 2, 1024);
      add(b + 12'h0C, $sformatf("RING%0d_HEAD", c), K_RO, 32'h3FF, 0);
      add(b + 12'h10, $sformatf("RING%0d_TAIL", c), K_RW, 32'h3FF, 0);
      add(b + 12'h14, $sformatf("RING%0d_CTRL", c), K_RCTRL, 32'h1, 0);
      add(b + 12'h18, $sformatf("RING%0d_STATUS", c), K_RO, 32'h3, 0);
    end
    for (int e = 0; e < 13; e++) add(12'h180 + 12'(4 * e), $sformatf("CNT%0d", e), K_WC, '1, 0);
    // power reads zero until the first window ends, and no sample leaves the port while unlocked
    for (int a = 0; a < 4; a++) begin
      bit [11:0] b = 12'h200 + 12'(32'h10 * a);
      add(b + 12'h0, $sformatf("METER%0d_POWER_LO", a), K_RO, '1, 0);
      add(b + 12'h4, $sformatf("METER%0d_POWER_HI", a), K_RO, 32'hFFFF, 0);
      add(b + 12'h8, $sformatf("METER%0d_PEAK", a), K_WC, '1, 0, 0);
      add(b + 12'hC, $sformatf("METER%0d_CLIP", a), K_WC, '1, 0, 0);
    end
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < 64; i++)
        add(12'h400 + 12'(32'h100 * c + 4 * i), $sformatf("WIN%0d_%0d", c, i), K_RW, 32'hFFFF, 0);
    for (int i = 0; i < 64; i++) add(12'h600 + 12'(4 * i), $sformatf("PULSE%0d", i), K_RW, '1, 0);
    val.delete();
    foreach (map[i]) val[map[i].addr] = map[i].reset;
  endfunction

  function bit [31:0] byte_mask(bit [3:0] strb);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  // Read value after a write of data under strb, from the access type
  function bit [31:0] after_write(reg_t r, bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] m = byte_mask(strb);
    bit [31:0] v = ((old & ~m) | (data & m)) & r.mask;
    case (r.kind)
      K_RW: return v;
      K_ADV: return (v > ADVANCE_MAX) ? ADVANCE_MAX : v;
      K_RCTRL: return strb[0] ? {31'd0, data[0]} : old;
      default: return old;
    endcase
  endfunction

  // BUS ACCESSES
  // AW and W together or W a cycle late, random PROT, response checked against
  // the update-cycle and read-latency rules
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
             output longint upd, input bit may_split = 1);
    bit     aw_done = 0;
    bit     w_done = 0;
    bit     w_late = may_split && ($urandom_range(3) == 0);
    longint last_hs = -1;
    longint start;
    env.bus.lock();
    @(negedge ctl.clk);
    vif.awvalid <= 1'b1;
    vif.awaddr <= addr;
    vif.awprot <= 3'($urandom);
    vif.wvalid <= !w_late;
    vif.wdata <= data;
    vif.wstrb <= strb;
    vif.bready <= 1'b1;
    upd = -1;
    start = ctl.cycle;
    forever begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > 2000) $fatal(1, "[regmap] write of %h to %h not answered", data, addr);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        last_hs = ctl.cycle;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        last_hs = ctl.cycle;
      end
      if (vif.bvalid && upd < 0) begin
        upd = ctl.cycle;
        if (!(aw_done && w_done && upd == last_hs + 1))
          env.error($sformatf("BVALID of the write to %h in cycle %0d, last handshake in %0d", addr, upd,
                              last_hs));
      end
      if (vif.bvalid && vif.bready) begin
        resp = vif.bresp;
        break;
      end
      @(negedge ctl.clk);
      if (aw_done) vif.awvalid <= 1'b0;
      vif.wvalid <= !w_done;
    end
    @(negedge ctl.clk);
    env.bus.idle();
    env.bus.busy = 0;
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp, output longint taken);
    longint ar_at = -1;
    longint start;
    env.bus.lock();
    @(negedge ctl.clk);
    vif.arvalid <= 1'b1;
    vif.araddr <= addr;
    vif.arprot <= 3'($urandom);
    vif.rready <= 1'b1;
    start = ctl.cycle;
    forever begin
      @(posedge ctl.clk);
      if (ctl.cycle - start > 2000) $fatal(1, "[regmap] read of %h not answered", addr);
      if (vif.rvalid) begin
        if (ar_at < 0 || ctl.cycle != ar_at + 3)
          env.error($sformatf("RVALID of the read of %h in cycle %0d, AR handshake in %0d", addr,
                              ctl.cycle, ar_at));
        data = vif.rdata;
        resp = vif.rresp;
        break;
      end
      if (vif.arvalid && vif.arready) begin
        ar_at = ctl.cycle;
        @(negedge ctl.clk);
        vif.arvalid <= 1'b0;
      end else @(negedge ctl.clk);
    end
    taken = ar_at + 1;
    @(negedge ctl.clk);
    env.bus.idle();
    env.bus.busy = 0;
  endtask

  // Write, checking the response
  task wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit [1:0] exp_resp = OKAY);
    bit [1:0] resp;
    longint   upd;
    write(addr, data, strb, resp, upd);
    n_checks++;
    if (resp != exp_resp)
      env.error($sformatf("write of %h to %h, strobes %b: response %0d, expected %0d", data, addr, strb, resp,
                          exp_resp));
  endtask

  // Read, checking the response and the value
  task rd_expect(bit [11:0] addr, bit [31:0] exp, string what, bit [1:0] exp_resp = OKAY);
    bit [31:0] v;
    bit [1:0]  resp;
    longint    taken;
    read(addr, v, resp, taken);
    n_checks++;
    if (resp != exp_resp || v != exp)
      env.error($sformatf("%s: read of %h gave %h with response %0d, expected %h with %0d", what, addr, v, resp,
                          exp, exp_resp));
  endtask

  task rd(bit [11:0] addr, output bit [31:0] v, output longint taken);
    bit [1:0] resp;
    read(addr, v, resp, taken);
    n_checks++;
    if (resp != OKAY) env.error($sformatf("read of %h answered %0d", addr, resp));
  endtask

  // Every register whose value is known, against the expected values
  task check_all(string when);
    foreach (map[i]) begin
      if (map[i].kind == K_TIME || !map[i].reset_known) continue;
      rd_expect(map[i].addr, val[map[i].addr], {map[i].name, " ", when});
    end
  endtask

  // MAP CHECKS
  // Reset values, reserved bits, byte strobes, read-only and write-to-clear
  // registers, commands while unlocked and unmapped addresses. The block stays unlocked.
  task map_checks();
    bit [31:0] v;
    longint    taken;
    bit [11:0] unmapped[$];

    // reset values
    foreach (map[i]) begin
      if (map[i].kind == K_TIME) continue;
      if (!map[i].reset_known) begin
        rd(map[i].addr, v, taken);
        val[map[i].addr] = v;
        continue;
      end
      rd_expect(map[i].addr, map[i].reset, {"reset value of ", map[i].name});
    end
    for (int k = 5; k < 8; k++) rd_expect(12'(k), VERSION, "VERSION at an unaligned address");

    // reserved bits: every writable bit set, then random data under random strobes
    foreach (map[i]) begin
      reg_t      m = map[i];
      bit [31:0] d;
      bit [3:0]  s;
      if (!(m.kind inside {K_RW, K_ADV, K_RCTRL})) continue;
      for (int k = 0; k < 3; k++) begin
        d = (k == 1) ? 32'h0 : (k == 0) ? '1 : $urandom;
        s = (k == 2) ? 4'($urandom) : 4'hF;
        // enabling a ring and its abort pulse are left to the ring runs
        if (m.kind == K_RCTRL) d[1:0] = 2'b00;
        if (m.hi != 0) begin
          // fields with a stated range get values inside it and the whole word
          d = (d & ~m.mask) | $urandom_range(m.hi, m.lo);
          if (k == 0) d = ~m.mask | m.hi;
          s = 4'hF;
        end
        wr(m.addr, d, s);
        val[m.addr] = after_write(m, val[m.addr], d, s);
        rd_expect(m.addr, val[m.addr], $sformatf("%s after writing %h under strobes %b", m.name, d, s));
      end
      // no strobe: a legal write that changes nothing
      wr(m.addr, ~val[m.addr], 4'h0);
      rd_expect(m.addr, val[m.addr], {m.name, " after a write with no strobe"});
    end

    // ADVANCE stored as ADVANCE_MAX above it
    wr(12'h018, ADVANCE_MAX + 1);
    rd_expect(12'h018, ADVANCE_MAX, "ADVANCE written ADVANCE_MAX + 1");
    wr(12'h018, ADVANCE_MAX);
    rd_expect(12'h018, ADVANCE_MAX, "ADVANCE written ADVANCE_MAX");
    wr(12'h018, ADVANCE_MAX - 1);
    rd_expect(12'h018, ADVANCE_MAX - 1, "ADVANCE written ADVANCE_MAX - 1");
    wr(12'h018, 32'h00FF_FFFF);
    rd_expect(12'h018, ADVANCE_MAX, "ADVANCE written all ones in [23:0]");
    val[12'h018] = ADVANCE_MAX;

    // the word address ignores bits [1:0]
    wr(12'h023, 32'h155);
    val[12'h020] = 32'h155;
    rd_expect(12'h021, 32'h155, "SFN_INIT written and read through unaligned addresses");

    // read-only registers refuse writes and keep their values
    foreach (map[i])
      if (map[i].kind inside {K_RO, K_TIME}) begin
        wr(map[i].addr, '1, 4'hF, SLVERR);
        wr(map[i].addr, $urandom, 4'($urandom), SLVERR);
        if (map[i].kind == K_RO) rd_expect(map[i].addr, val[map[i].addr], {map[i].name, " after writes"});
      end

    // write-to-clear registers ignore the written data
    foreach (map[i])
      if (map[i].kind == K_WC) begin
        wr(map[i].addr, 32'hFFFF_FFFE);
        rd_expect(map[i].addr, val[map[i].addr], {map[i].name, " after a write with bit 0 low"});
      end
    for (int a = 0; a < 4; a++) begin
      bit [11:0] b = 12'h200 + 12'(32'h10 * a);
      wr(b + 12'h8, 32'h1);
      wr(b + 12'hC, 32'h1);
      val[b+12'h8] = 0;
      val[b+12'hC] = 0;
      rd_expect(b + 12'h8, 0, $sformatf("METER%0d_PEAK after a clear with no sample", a));
      rd_expect(b + 12'hC, 0, $sformatf("METER%0d_CLIP after a clear with no sample", a));
    end
    wr(12'h010, '1);
    rd_expect(12'h010, 0, "IRQ_STATUS after writing all ones with no status bit set");
    wr(12'h014, 32'h1_FFFF);
    repeat (3) @(negedge ctl.clk);
    n_checks++;
    if (ctl.irq !== 1'b0) env.error("o_irq high with every enable set and no status bit set");
    wr(12'h014, 0);
    val[12'h014] = 0;

    // commands while unlocked
    wr(12'h008, 32'hFFFF_FFFC);
    rd_expect(12'h008, 0, "CTRL after writing the bits outside its commands");
    wr(12'h008, 32'h1, 4'hE);
    rd_expect(12'h008, 0, "CTRL after COMMIT_REQ without strobe 0");
    wr(12'h008, 32'h2, 4'hE);
    rd_expect(12'h00C, 0, "STATUS after RELOCK without strobe 0");
    wr(12'h008, 32'h1);
    rd_expect(12'h008, 32'h1, "CTRL after COMMIT_REQ");
    rd_expect(12'h00C, 32'h2, "STATUS with COMMIT_REQ pending");
    wr(12'h008, 32'h0);
    rd_expect(12'h008, 32'h1, "CTRL after writing 0 to a pending COMMIT_REQ");
    val[12'h008] = 1;
    val[12'h00C] = 2;
    relock_unlocked();

    // unmapped addresses, among them words that alias mapped ones on a dropped address bit
    unmapped = '{12'h02C, 12'h030, 12'h03C, 12'h068, 12'h07C, 12'h0A4, 12'h0BC, 12'h0E4, 12'h0FC, 12'h11C,
                 12'h13C, 12'h140, 12'h15C, 12'h17C, 12'h1B4, 12'h1FC, 12'h240, 12'h24C, 12'h3FC, 12'h700,
                 12'h7FC, 12'h800, 12'h81C, 12'h820, 12'h840, 12'hA00, 12'hC14, 12'hE00, 12'hFFC, 12'h02E,
                 12'h703};
    foreach (unmapped[i]) begin
      rd_expect(unmapped[i], 0, "unmapped read", SLVERR);
      wr(unmapped[i], '1, 4'hF, SLVERR);
      wr(unmapped[i], $urandom, 4'($urandom), SLVERR);
    end
    check_all("after the unmapped and read-only writes");
  endtask

  // RELOCK while unlocked: flush busy from the update cycle r for at least
  // FLUSH_DRAIN + 1 cycles, no commit while flushing, CTRL.RELOCK reads 0
  task relock_unlocked();
    bit [31:0] v;
    bit [1:0]  resp;
    longint    r;
    longint    taken;
    longint    end_seen = -1;
    write(12'h008, 32'h2, 4'hF, resp, r);
    n_checks++;
    if (resp != OKAY) env.error($sformatf("RELOCK while unlocked answered %0d", resp));
    rd_expect(12'h008, 32'h1, "CTRL after RELOCK with COMMIT_REQ pending");
    do begin
      rd(12'h00C, v, taken);
      n_checks++;
      if (v[1:0] != 2'b10) env.error($sformatf("STATUS %h in cycle %0d, relock + %0d", v, taken, taken - r));
      if (!v[2]) end_seen = taken;
      else if (taken > r + 20000) break;
      if (!v[2] && taken <= r + FLUSH_DRAIN + 1)
        env.error($sformatf("flush busy low in cycle %0d, relock + %0d", taken, taken - r));
    end while (end_seen < 0);
    if (end_seen < 0) env.error("flush still busy 20,000 cycles after a relock while unlocked");
    else $display("[regmap] relock while unlocked in cycle %0d, flush over by relock + %0d", r, end_seen - r);
  endtask

  // COMMIT CHECKS
  // Lock 1 takes ADVANCE_MAX and SFN_INIT with no commit requested and
  // CLIP_LEVEL 0 in the shadow only, so the all-zero samples of the idle
  // carriers must not count as clipped. ADVANCE, SFN_INIT and COMMIT_REQ
  // are written while locked and take effect at the next lock after a relock,
  // whose first boundary commits. Four such locks read the commit edge on both
  // sides, and the last one counts every port sample as clipped from the DAC
  // frame marker on. Four locks after a reset then place the request and a
  // shadow write on either side of the cut-off.
  task commit_checks();
    bit [31:0] v;
    longint    p1;
    longint    o1;
    longint    p;
    longint    o;
    longint    k;
    bit [9:0]  sfn1 = 10'($urandom);
    bit [9:0]  sfn2 = sfn1 ^ 10'h2A5;
    int        advance2 = ADVANCE_MAX - 1000 - $urandom_range(2000);

    wr(12'h018, ADVANCE_MAX);
    wr(12'h020, sfn1);
    wr(12'h064, 0);
    rd_expect(12'h064, 0, "CLIP_LEVEL shadow");
    p1 = ctl.cycle + 400;
    o1 = p1 + FRAME_CYC - ADVANCE_MAX - L_OUT;
    if (watchdog_at < p1 + 400_000) watchdog_at = p1 + 400_000;
    env.pulse.start(p1);
    env.pulse.add(p1 + 5000);  // a stray pulse: one pulse error
    $display("[regmap] lock 1 at %0d, SFN_INIT %0d", p1, sfn1);

    // lock 1 without a commit
    env.wait_until(p1 + 20000);
    rd_expect(12'h00C, 32'h1, "STATUS after lock 1");
    rd_expect(12'h010, (1 << IRQ_LOCKED) | (1 << IRQ_PULSE_ERR), "IRQ_STATUS after lock 1 and a stray pulse");
    rd_expect(CNT_PULSE_ERR, 1, "pulse error counter after a stray pulse");
    rd_expect(12'h028, 0, "FRAME_STATUS before the first frame start");
    check_time(o1, "lock 1");
    wr(12'h024, '1, 4'hF, SLVERR);
    check_time(o1, "lock 1, after a write to TIME");
    check_no_clip("lock 1, CLIP_LEVEL 0 in the shadow only", p1);

    // write-one-to-clear under strobes
    wr(12'h010, 1 << IRQ_LOCKED, 4'b1101);
    wr(12'h010, ~((1 << IRQ_LOCKED) | (1 << IRQ_PULSE_ERR)));
    rd_expect(12'h010, (1 << IRQ_LOCKED) | (1 << IRQ_PULSE_ERR), "IRQ_STATUS after writes of other bits");
    wr(12'h010, 1 << IRQ_PULSE_ERR);
    rd_expect(12'h010, 1 << IRQ_LOCKED, "IRQ_STATUS after clearing the pulse error");
    wr(12'h010, 1 << IRQ_LOCKED, 4'b0010);
    rd_expect(12'h010, 0, "IRQ_STATUS after clearing LOCKED through byte 1 alone");

    // counter clears need bit 0 under strobe 0
    wr(CNT_PULSE_ERR, 32'hFFFF_FFFE);
    wr(CNT_PULSE_ERR, 32'h1, 4'hE);
    rd_expect(CNT_PULSE_ERR, 1, "pulse error counter after writes that do not clear");
    wr(CNT_PULSE_ERR, 32'h1, 4'h1);
    rd_expect(CNT_PULSE_ERR, 0, "pulse error counter after a clear");

    // settings taken at the lock, written while locked
    wr(12'h018, advance2);
    wr(12'h020, sfn2);
    rd_expect(12'h018, advance2, "ADVANCE written while locked");
    rd_expect(12'h020, sfn2, "SFN_INIT written while locked");
    check_time(o1, "lock 1, after ADVANCE was written");

    // a request after the first boundary waits for the next one
    wr(12'h008, 32'h1);
    env.wait_until(p1 + 60000);
    rd_expect(12'h008, 32'h1, "CTRL with the request waiting for the next frame boundary");
    rd_expect(12'h00C, 32'h3, "STATUS with the request waiting for the next frame boundary");
    rd_expect(12'h010, 0, "IRQ_STATUS with no commit");
    env.wait_until(o1 + L_OUT + 2000);
    rd_expect(12'h028, {18'd0, 4'd0, sfn1}, "FRAME_STATUS in subframe 0 of the first frame of lock 1");
    check_time(o1, "lock 1, in the first frame");
    check_no_clip("lock 1, after the DAC frame marker", p1);

    // the commit edge, read on each side in a lock of its own
    for (int e = 0; e < 4; e++) begin
      relock_pending();
      lock_soon(advance2, p, o, k);
      env.wait_until(p + 100);
      rd_expect(12'h008, 32'h1, "CTRL after a lock, before its first boundary");
      check_irq(1 << IRQ_LOCKED, "after a lock, before its first boundary");
      check_time(o, "after a lock with ADVANCE written while locked");
      case (e)
        0: begin
          read_at(12'h008, k, v);
          if (v != 32'h1) env.error($sformatf("CTRL %h in the commit cycle %0d", v, k));
        end
        1: begin
          read_at(12'h008, k + 1, v);
          if (v != 32'h0) env.error($sformatf("CTRL %h in cycle %0d, after the commit cycle", v, k + 1));
        end
        2: begin
          read_at(12'h010, k, v);
          if (v[IRQ_COMMIT]) env.error($sformatf("IRQ_STATUS %h in the commit cycle %0d", v, k));
        end
        default: begin
          read_at(12'h010, k + 1, v);
          if (!v[IRQ_COMMIT]) env.error($sformatf("IRQ_STATUS %h in cycle %0d, after the commit cycle", v, k + 1));
        end
      endcase
      rd_expect(12'h008, 32'h0, "CTRL after the commit");
      rd_expect(12'h00C, 32'h1, "STATUS after the commit");
      check_irq((1 << IRQ_COMMIT) | (1 << IRQ_LOCKED), "after the commit");
      wr(12'h010, 1 << IRQ_COMMIT);
      check_irq(1 << IRQ_LOCKED, "after clearing COMMIT alone");
      wr(12'h010, 1 << IRQ_LOCKED);
      if (e < 3) wr(12'h008, 32'h1);
    end

    // clip counts from each antenna's frame marker on (antenna delays are 0)
    env.wait_until(o + L_OUT + 2000);
    rd_expect(12'h028, {18'd0, 4'd0, sfn2}, "FRAME_STATUS in subframe 0 of the first frame after a relock");
    check_time(o, "in the first frame after a relock");
    check_clip_window(o + L_OUT, 6000);
    clear_clip_under_strobes();

    // cut-off of the request (update cycle k - 1 commits, k does not, and a
    // set in k + 1 stays pending) and of a shadow write (update cycle k is in
    // the bank, k + 1 is not)
    cut_off(advance2, 0, -1, 1, NONE, 1, 0, 1, "request updated in cycle k - 1");
    cut_off(advance2, 0, 0, 1, NONE, 0, 1, 0, "request updated in cycle k");
    cut_off(advance2, 1, 1, 1, NONE, 1, 1, 1, "request pending and set again in cycle k + 1");
    cut_off(advance2, 1, NONE, 0, 0, 1, 0, 1, "CLIP_LEVEL updated in cycle k");
    cut_off(advance2, 1, NONE, 0, 1, 1, 0, 0, "CLIP_LEVEL updated in cycle k + 1");

    // table writes around the load of the commit in cycle k
    table_hold(advance2, 12'h414, 32'hFFFF, -1, 0, "WIN0 tap 5, handshake in k - 1");
    table_hold(advance2, 12'h5FC, 32'hFFFF, 0, 1, "WIN1 tap 63, handshake in k");
    table_hold(advance2, 12'h644, '1, 192, 1, "PULSE tap 17, handshake in k + 192");
    table_hold(advance2, 12'h6FC, '1, 193, 0, "PULSE tap 63, handshake in k + 193");
    table_hold(advance2, 12'h090, '1, 0, 0, "CAR0_NCO_FREQ, handshake in k");
  endtask

  // After a reset: a write to addr whose AW and W handshakes are both in cycle
  // k + at, for a lock whose first boundary commits in cycle k. A held write
  // updates in k + 194 and a read of the word offered with it returns the old value.
  task table_hold(int advance, bit [11:0] addr, bit [31:0] mask, int at, bit held, string what);
    longint    p;
    longint    o;
    longint    k;
    longint    hs;
    longint    upd = -1;
    longint    ar_at = -1;
    longint    want;
    bit        aw_done = 0;
    bit        w_done = 0;
    bit        r_done = !held;
    bit        b_done = 0;
    bit [31:0] old = $urandom & mask;
    bit [31:0] data = ~old;
    bit [31:0] v;
    bit [1:0]  bresp;
    env.pulse.shift_next(-1);
    env.reset_and_access();
    repeat (8) @(negedge ctl.clk);
    wr(12'h018, advance);
    wr(12'h008, 32'h1);
    wr(addr, old);
    lock_soon(advance, p, o, k);
    hs = k + at;
    want = held ? k + 194 : hs + 1;

    env.bus.lock();
    env.wait_until(hs);
    vif.awvalid <= 1'b1;
    vif.awaddr <= addr;
    vif.wvalid <= 1'b1;
    vif.wdata <= data;
    vif.wstrb <= 4'hF;
    vif.bready <= 1'b1;
    vif.arvalid <= held;
    vif.araddr <= addr;
    vif.rready <= 1'b1;
    while (!(b_done && r_done)) begin
      @(posedge ctl.clk);
      if (ctl.cycle > hs + 1000) $fatal(1, "[regmap] %s: write not answered", what);
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (vif.arvalid && vif.arready) ar_at = ctl.cycle;
      if (vif.bvalid && upd < 0) begin
        upd = ctl.cycle;
        bresp = vif.bresp;
        b_done = 1;
      end
      if (vif.rvalid && !r_done) begin
        v = vif.rdata;
        r_done = 1;
        n_checks++;
        if (ctl.cycle != ar_at + 3 || vif.rresp != OKAY || v != old)
          env.error($sformatf("%s: read during the load gave %h with response %0d in cycle %0d, AR in %0d, expected %h",
                              what, v, vif.rresp, ctl.cycle, ar_at, old));
      end
      @(negedge ctl.clk);
      if (aw_done) vif.awvalid <= 1'b0;
      if (w_done) vif.wvalid <= 1'b0;
      if (ar_at >= 0) vif.arvalid <= 1'b0;
    end
    @(negedge ctl.clk);
    env.bus.idle();
    env.bus.busy = 0;
    n_checks++;
    if (upd != want || bresp != OKAY)
      env.error($sformatf("%s: BVALID in cycle %0d with response %0d, expected in %0d (commit in %0d)", what, upd,
                          bresp, want, k));
    else $display("[regmap] %s: BVALID in cycle %0d, commit in %0d", what, upd, k);
    rd_expect(addr, data & mask, {what, ": the word after the write"});
    rd_expect(12'h008, 0, {what, ": CTRL after the commit"});
  endtask

  // IRQ_STATUS against exp, DAC saturation left out once the clip level of 0
  // may have reached the DAC unit
  task check_irq(bit [31:0] exp, string when);
    bit [31:0] v;
    longint    taken;
    rd(12'h010, v, taken);
    n_checks++;
    if ((v & ~(32'h1 << IRQ_SAT_DAC)) != exp)
      env.error($sformatf("IRQ_STATUS %h %s, expected %h apart from bit %0d", v, when, exp, IRQ_SAT_DAC));
  endtask

  // RELOCK with a request pending: flush busy, unlocked, the request kept
  task relock_pending();
    bit [31:0] v;
    bit [1:0]  resp;
    longint    r;
    longint    taken;
    write(12'h008, 32'h2, 4'hF, resp, r);
    n_checks++;
    if (resp != OKAY) env.error($sformatf("RELOCK answered %0d", resp));
    env.pulse.shift_next(-1);
    do begin
      rd(12'h00C, v, taken);
      n_checks++;
      if (v[1:0] != 2'b10) env.error($sformatf("STATUS %h in cycle %0d, relock + %0d", v, taken, taken - r));
    end while (v[2] && taken < r + 20000);
    if (v[2]) env.error("flush still busy 20,000 cycles after the relock");
    rd_expect(12'h008, 32'h1, "CTRL after the relock");
  endtask

  // Lock 300 cycles from now; o is the output-time start of the first frame
  // and k the cycle of its commit
  task lock_soon(int advance, output longint p, output longint o, output longint k);
    p = ctl.cycle + 300;
    o = p + FRAME_CYC - advance - L_OUT;
    k = o - LOOKAHEAD - 16;
    env.pulse.shift_next(p);
    $display("[regmap] lock in cycle %0d, ADVANCE %0d, commit expected in cycle %0d", p, advance, k);
  endtask

  // Write timed to update in cycle u
  task write_at(bit [11:0] addr, bit [31:0] data, longint u);
    bit [1:0] resp;
    longint   upd;
    if (ctl.cycle > u - 3) env.error($sformatf("too late for a write of %h updating in cycle %0d", addr, u));
    env.wait_until(u - 2);
    write(addr, data, 4'hF, resp, upd, 0);
    n_checks++;
    if (resp != OKAY || upd != u)
      env.error($sformatf("write of %h updated in cycle %0d with response %0d, wanted in %0d", addr, upd, resp, u));
  endtask

  // After a reset: a lock whose first boundary is in cycle k, with the request
  // written before the lock, updating in k + req_at, or both, and CLIP_LEVEL 0
  // written before the lock or updating in k + clip_at. Read in k + 400,
  // before the DAC frame marker, while the DAC unit uses the frame bank as it is.
  task cut_off(int advance, bit req_before, int req_at, bit clip_before, int clip_at, bit commits, bit pending,
               bit counts, string what);
    longint    p;
    longint    o;
    longint    k;
    longint    t[4];
    bit [31:0] c[4];
    env.pulse.shift_next(-1);
    env.reset_and_access();
    repeat (8) @(negedge ctl.clk);
    wr(12'h018, advance);
    if (clip_before) wr(12'h064, 0);
    if (req_before) wr(12'h008, 32'h1);
    for (int a = 0; a < 4; a++) wr(12'h20C + 12'(32'h10 * a), 32'h1);
    lock_soon(advance, p, o, k);
    if (req_at != NONE) write_at(12'h008, 32'h1, k + req_at);
    if (clip_at != NONE) write_at(12'h064, 32'h0, k + clip_at);
    env.wait_until(k + 400);
    rd_expect(12'h008, pending, {what, ": CTRL"});
    check_irq(commits ? (1 << IRQ_COMMIT) | (1 << IRQ_LOCKED) : (1 << IRQ_LOCKED), {what, ":"});
    rd_expect(12'h064, 0, {what, ": CLIP_LEVEL shadow"});
    for (int a = 0; a < 4; a++) rd(12'h20C + 12'(32'h10 * a), c[a], t[a]);
    // the delay from the frame bank to the clip compare is not given, so
    // the first few samples after the commit may fall on either side
    for (int a = 0; a < 4; a++) begin
      int hi = env.mon.first_at(t[a] - 2) - env.mon.first_at(k - 2);
      int lo = env.mon.first_at(t[a] - 2) - env.mon.first_at(k + 12);
      n_checks++;
      if (hi < 50 || (counts && (c[a] < lo || c[a] > hi)) || (!counts && c[a] != 0))
        env.error($sformatf("%s: METER%0d_CLIP %0d in cycle %0d, %0d to %0d port samples since the commit cycle %0d",
                            what, a, c[a], t[a], lo, hi, k));
    end
    $display("[regmap] %s: clip counts %p", what, c);
  endtask

  // TIME against cycle - O0 in the cycle the read takes its value
  task check_time(longint o0, string when);
    bit [31:0] v;
    bit [31:0] exp;
    longint    taken;
    rd(12'h024, v, taken);
    exp = 32'(taken - o0);
    n_checks++;
    if (v != exp) env.error($sformatf("%s: TIME %0d in cycle %0d, expected %0d", when, v, taken, exp));
  endtask

  // No antenna counts a clipped sample although samples leave the port
  task check_no_clip(string when, longint from);
    int n;
    for (int a = 0; a < 4; a++) rd_expect(12'h20C + 12'(32'h10 * a), 0, $sformatf("%s: METER%0d_CLIP", when, a));
    rd_expect(CNT_SAT_DAC, 0, {when, ": DAC saturation counter"});
    n = env.mon.first_at(ctl.cycle) - env.mon.first_at(from);
    $display("[regmap] %s: %0d port samples since the lock", when, n);
    n_checks++;
    if (n == 0) env.error({when, ": no port sample since the lock"});
  endtask

  // Read timed to take its value in cycle at
  task read_at(bit [11:0] addr, longint at, output bit [31:0] v);
    bit [1:0] resp;
    longint   taken;
    if (ctl.cycle > at - 2) env.error($sformatf("too late for a read of %h in cycle %0d", addr, at));
    env.wait_until(at - 2);
    read(addr, v, resp, taken);
    n_checks++;
    if (resp != OKAY || taken != at)
      env.error($sformatf("read of %h taken in cycle %0d with response %0d, wanted in %0d", addr, taken, resp, at));
  endtask

  // Clip counts over a window after the frame markers grow by exactly the
  // port samples in it, and the DAC saturation counter by four per sample
  task check_clip_window(longint marker, longint span);
    bit [31:0] c0[4];
    bit [31:0] c1[4];
    longint    t0[4];
    longint    t1[4];
    bit [31:0] s0;
    bit [31:0] s1;
    longint    u0;
    longint    u1;
    int        n_sat;
    if (ctl.cycle < marker + 100) env.error("clip window starts before the frame marker");
    rd(CNT_SAT_DAC, s0, u0);
    for (int a = 0; a < 4; a++) rd(12'h20C + 12'(32'h10 * a), c0[a], t0[a]);
    env.wait_until(ctl.cycle + span);
    for (int a = 0; a < 4; a++) rd(12'h20C + 12'(32'h10 * a), c1[a], t1[a]);
    rd(CNT_SAT_DAC, s1, u1);
    for (int a = 0; a < 4; a++) begin
      int n = env.mon.first_at(t1[a] - 2) - env.mon.first_at(t0[a] - 2);
      n_checks++;
      if (c1[a] - c0[a] != n || n == 0)
        env.error($sformatf("METER%0d_CLIP went from %0d (cycle %0d) to %0d (cycle %0d), %0d port samples between",
                            a, c0[a], t0[a], c1[a], t1[a], n));
      else $display("[regmap] antenna %0d: %0d clipped samples counted over %0d cycles", a, n, t1[a] - t0[a]);
    end
    // the event to counter delay of the DAC unit is not given, so one sample either side is allowed
    n_sat = 4 * (env.mon.first_at(u1 - 2) - env.mon.first_at(u0 - 2));
    n_checks++;
    if (s1 - s0 > n_sat + 4 || s1 - s0 + 4 < n_sat)
      env.error($sformatf("DAC saturation counter grew by %0d from cycle %0d to %0d, %0d samples of four antennas",
                          s1 - s0, u0, u1, n_sat));
  endtask

  // A clip clear needs bit 0 under strobe 0, and clears that antenna alone
  task clear_clip_under_strobes();
    bit [31:0] held[4];
    bit [31:0] now[4];
    longint    t[4];
    longint    u;
    bit [1:0]  resp;
    for (int a = 0; a < 4; a++) rd(12'h20C + 12'(32'h10 * a), held[a], t[a]);
    wr(12'h20C, 32'h1, 4'hE);
    wr(12'h21C, 32'hFFFF_FFFE);
    write(12'h22C, 32'h1, 4'h1, resp, u);
    for (int a = 0; a < 4; a++) rd(12'h20C + 12'(32'h10 * a), now[a], t[a]);
    n_checks++;
    if (now[0] <= held[0] || now[1] <= held[1] || now[3] <= held[3])
      env.error($sformatf("clip counts went from %p to %p after writes that do not clear", held, now));
    // the clear lands within a sample, whichever side of it the DAC unit counts the sample
    begin
      int n = env.mon.first_at(t[2] - 2) - env.mon.first_at(u - 3);
      n_checks++;
      if (resp != OKAY || now[2] > n + 1 || now[2] + 1 < n)
        env.error($sformatf("METER2_CLIP %0d in cycle %0d after its clear in cycle %0d, %0d port samples between",
                            now[2], t[2], u, n));
    end
  endtask
endclass
