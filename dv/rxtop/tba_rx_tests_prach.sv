class tba_rx_prach_tests;
  localparam longint TS = 16;  // cycles per Ts
  localparam longint SUBFRAME_TS = 30720;
  localparam longint SEQ_TS = 24576;
  localparam int CNT_RING_FULL = 7;
  localparam int CNT_PRACH_SKIP = 10;

  tba_rx_env env;
  string     name;
  longint    s0;
  int        cp_ts[5] = '{3168, 21024, 6240, 21024, 448};

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.name = name;
    this.s0 = s0;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_prach_tests p;
    if (!(name inside {"prach_ring_full", "prach_relock", "prach_relock_mid", "prach_skip"})) return;
    p = new(env, name, s0);
    p.configure();
    fork
      p.actions();
    join_none
  endtask

  function void configure();
    // the PRACH ring of carrier 0 is not read until the test lets it go
    if (name == "prach_ring_full") env.sw.hold[2] = 1;
  endfunction

  task actions();
    while (env.t0 < 0) @(negedge env.ctl.clk);
    case (name)
      "prach_ring_full": ring_full();
      "prach_relock", "prach_relock_mid": relock();
      "prach_skip": skip();
      default: ;
    endcase
  endtask

  // SETTINGS OF THE RUN LINE
  // Each test needs its PRACH settings fixed on the run line.
  function bit need(string key, int want);
    return env.need(name, key, want);
  endfunction

  // First CP sample and last sequence sample of an occasion in subframe sf of
  // frame 0 of a lock, formats 0 to 3
  function longint occ_first(longint start, int sf);
    return start + TS * SUBFRAME_TS * sf;
  endfunction

  function longint rep_last(longint start, int fmt, int sf, int rep);
    return start + TS * (SUBFRAME_TS * sf + cp_ts[fmt] + SEQ_TS * (rep + 1) - 1);
  endfunction

  // PORT RECORD
  // Published slots of a ring: header answered OKAY, in order of publication
  function void published(int r, ref tba_rx_slot_trace out[$]);
    out.delete();
    foreach (env.ddr.closed[k])
      if (env.ddr.closed[k].ring == r && env.ddr.closed[k].header.resp == 2'b00) out.push_back(env.ddr.closed[k]);
  endfunction

  function int bursts_after(int r, longint from);
    int n = 0;
    foreach (env.ddr.all_bursts[i])
      if (env.ddr.all_bursts[i].ring == r && env.ddr.all_bursts[i].aw_at - env.t0 > from) n++;
    return n;
  endfunction

  // Slot k of the list holds slot index, sequence number, subframe and repetition
  function void expect_slots(int r, int sfs[$], int reps[$], int first_index, int first_seq, int sfn = -1);
    tba_rx_slot_trace got[$];
    published(r, got);
    if (got.size() != sfs.size()) begin
      env.error($sformatf("ring %0d: %0d PRACH slots published, expected %0d", r, got.size(), sfs.size()));
      return;
    end
    foreach (got[k]) begin
      bit [31:0] h0 = got[k].hdr[0];
      int        want_index = (first_index + k) % env.sw.slots[r];
      if (got[k].slot != want_index || got[k].hdr[3] != 32'(first_seq + k) || h0[13:10] != sfs[k] ||
          h0[17:14] != reps[k] || !h0[19] || h0[18] != (r - 2) || (sfn >= 0 && h0[9:0] != sfn))
        env.error($sformatf("ring %0d PRACH slot %0d: index %0d seq %0d SFN %0d sf %0d rep %0d, expected index %0d seq %0d sf %0d rep %0d",
                            r, k, got[k].slot, got[k].hdr[3], h0[9:0], h0[13:10], h0[17:14], want_index,
                            first_seq + k, sfs[k], reps[k]));
    end
    $display("[prach] ring %0d: %0d PRACH slots as expected", r, got.size());
  endfunction

  task read_ring(int r, int offset, output bit [31:0] v);
    env.sw.read(12'h100 + 12'(64 * r) + 12'(offset), v);
  endtask

  task expect_reg(string what, bit [11:0] addr, bit [31:0] mask, bit [31:0] want);
    bit [31:0] v;
    env.sw.read(addr, v);
    if ((v & mask) != want) env.error($sformatf("%s reads %0d, expected %0d", what, v & mask, want));
  endtask

  // RING FULL
  // Format 0 in subframes 0 to 2 on both carriers, and a PRACH ring of two
  // slots for carrier 0 that software does not read at first. The first
  // occasion fills it (one unread slot), the second finds it full: no write
  // on any antenna, one ring-full count and its interrupt bit. Software then
  // reads slot 0, and the third occasion goes to slot 1 with sequence number
  // 1, because a slot that was not written is not counted. Carrier 1 keeps
  // all three slots.
  task ring_full();
    longint margin = env.model.lat_prach;
    longint last[3];
    longint resume;
    longint first_closed;
    tba_rx_slot_trace got[$];
    if (!(need("prach_format0", 0) && need("prach_format1", 0) && need("prach_mask0", 7) &&
          need("prach_mask1", 7) && need("slots2", 2)))
      return;
    for (int sf = 0; sf < 3; sf++) last[sf] = rep_last(s0, 0, sf, 0);
    resume = last[1] + margin;
    if (resume + 20000 > last[2]) env.error("the consumer would resume after the third occasion has ended");

    env.wait_case(resume);
    published(2, got);
    first_closed = (got.size() > 0) ? got[0].closed_at - env.t0 : resume;
    expect_slots(2, '{0}, '{0}, 0, 0);
    expect_slots(3, '{0, 1}, '{0, 0}, 0, 0);
    if (bursts_after(2, first_closed) != 0)
      env.error($sformatf("ring 2: %0d bursts written while the ring was full", bursts_after(2, first_closed)));
    expect_reg("ring-full counter", tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * CNT_RING_FULL), 32'hFFFFFFFF, 1);
    expect_reg("IRQ_STATUS ring-full bit", tba_rx_pkg::RX_REG_IRQ_STATUS, 32'(1) << CNT_RING_FULL,
               32'(1) << CNT_RING_FULL);
    expect_reg("RXR_PROD of ring 2", 12'h180 + tba_rx_pkg::RXR_PROD, 32'h3FF, 1);
    expect_reg("RXR_SEQ of ring 2", 12'h180 + tba_rx_pkg::RXR_SEQ, 32'hFFFFFFFF, 1);
    expect_reg("RXR_SEQ of ring 3", 12'h1C0 + tba_rx_pkg::RXR_SEQ, 32'hFFFFFFFF, 2);
    $display("[prach] cycle %0d: consumer of ring 2 resumes", env.now());
    env.sw.hold[2] = 0;

    // the last checks come 1,000 cycles before the end of the run, inside the model's PRACH latency
    env.wait_case(env.tcase.run_cycles - 1000);
    expect_slots(2, '{0, 2}, '{0, 0}, 0, 0);
    expect_slots(3, '{0, 1, 2}, '{0, 0, 0}, 0, 0);
    expect_reg("ring-full counter", tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * CNT_RING_FULL), 32'hFFFFFFFF, 1);
  endtask

  // RELOCK
  // Format 2 in subframe 0 on both carriers and a relock shortly after the
  // first repetition's last sequence sample (prach_relock) or in the middle
  // of it (prach_relock_mid). Its capture samples need stream samples up to
  // 211 Ts beyond the last one, so no job of the repetition can have left,
  // and the flush stops both repetitions: no PRACH slot of the lock, and
  // every page back once the block is idle. The second lock captures format 0
  // in its subframe 0 on both carriers.
  task relock();
    longint relock_at = -1;
    longint pulse2;
    longint s0_2;
    longint advance = 0;
    longint sfn_init = 0;
    int     delay = 0;
    longint rep0;
    bit [31:0] st;
    tba_rx_slot_trace got[$];
    if (!(need("prach_format0", 2) && need("prach_format1", 2) && need("prach_mask0", 1) &&
          need("prach_mask1", 1) && need("prach_format0_2", 0) && need("prach_format1_2", 0) &&
          need("prach_mask0_2", 1) && need("prach_mask1_2", 1)))
      return;
    void'($value$plusargs("relock_after_prach=%d", delay));
    foreach (env.tcase.regs[i])
      if (env.tcase.regs[i].at >= 0 && env.tcase.regs[i].addr == tba_rx_pkg::RX_REG_CTRL &&
          env.tcase.regs[i].data[1] && relock_at < 0)
        relock_at = env.tcase.regs[i].at;
    foreach (env.tcase.regs[i]) begin
      if (env.tcase.regs[i].addr == tba_rx_pkg::RX_REG_ADVANCE) advance = env.tcase.regs[i].data;
      if (env.tcase.regs[i].addr == tba_rx_pkg::RX_REG_SFN_INIT) sfn_init = env.tcase.regs[i].data;
    end
    rep0 = rep_last(s0, 2, 0, 0);
    if (relock_at < 0 || env.tcase.pulses.size() < 2) begin
      env.error("the case has no relock and second pulse");
      return;
    end
    // the capture of the last sequence sample needs 188 Ts more (3,008 cycles)
    if (relock_at != rep0 + delay || delay > 2000)
      env.error($sformatf("relock in cycle %0d, expected %0d cycles (at most 2,000) after the first repetition ends in %0d",
                          relock_at, delay, rep0));
    pulse2 = env.tcase.pulses[1];
    s0_2 = pulse2 + tba_pkg::FRAME_CYC - advance;
    while (s0_2 % 4 != env.tcase.adc_first % 4) s0_2++;
    $display("[prach] relock in cycle %0d, first repetition ends in cycle %0d, second lock S0 %0d", relock_at, rep0,
             s0_2);

    // idle between the flush and the next pulse
    env.wait_case(pulse2 - 2000);
    env.sw.read(tba_rx_pkg::RX_REG_STATUS, st);
    // the commit request of the relock section stays pending until the new lock
    if (st[0] || st[2]) env.error($sformatf("STATUS %b before the second pulse, expected unlocked and no flush", st[2:0]));
    env.sw.read(tba_rx_pkg::RX_REG_POOL_STATUS, st);
    $display("[prach] cycle %0d: POOL_STATUS %h, %0d pages free", env.now(), st, st[7:0]);
    if (st[7:0] != tba_rx_pkg::RX_N_PAGE)
      env.error($sformatf("%0d pages free with the block idle after the flush, expected %0d", st[7:0],
                          tba_rx_pkg::RX_N_PAGE));
    for (int r = 2; r < 4; r++) begin
      published(r, got);
      if (got.size() != 0 || bursts_after(r, -1) != 0)
        env.error($sformatf("ring %0d: %0d bursts and %0d slots of the cut occasion", r, bursts_after(r, -1), got.size()));
    end

    env.wait_case(env.tcase.run_cycles - 1000);
    expect_slots(2, '{0}, '{0}, 0, 0, int'(sfn_init));
    expect_slots(3, '{0}, '{0}, 0, 0, int'(sfn_init));
  endtask

  // SKIP
  // Carrier 0 runs format 2 in subframes 0 and 1, and the record of subframe
  // 1 arrives while the first occasion runs (it ends 24,672 Ts into subframe
  // 1). Carrier 1 runs format 3 in subframes 0 to 2, and both later records
  // arrive while the first occasion runs (70,176 Ts), the second during its
  // second repetition. Three skips, each counted when its record arrives, and
  // only the two repetitions of each first occasion give slots.
  task skip();
    longint t1 = occ_first(s0, 1);
    longint t2 = occ_first(s0, 2);
    if (!(need("prach_format0", 2) && need("prach_format1", 3) && need("prach_mask0", 3) &&
          need("prach_mask1", 7)))
      return;
    env.wait_case(t1 - 1500);
    expect_reg("PRACH skip counter before subframe 1", tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * CNT_PRACH_SKIP),
               32'hFFFFFFFF, 0);
    env.wait_case(t1 + 1500);
    expect_reg("PRACH skip counter after subframe 1 starts", tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * CNT_PRACH_SKIP),
               32'hFFFFFFFF, 2);
    expect_reg("IRQ_STATUS PRACH skip bit", tba_rx_pkg::RX_REG_IRQ_STATUS, 32'(1) << CNT_PRACH_SKIP,
               32'(1) << CNT_PRACH_SKIP);
    env.wait_case(t2 - 1500);
    expect_reg("PRACH skip counter before subframe 2", tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * CNT_PRACH_SKIP),
               32'hFFFFFFFF, 2);
    env.wait_case(t2 + 1500);
    expect_reg("PRACH skip counter after subframe 2 starts", tba_rx_pkg::RX_REG_CNT_BASE + 12'(4 * CNT_PRACH_SKIP),
               32'hFFFFFFFF, 3);

    env.wait_case(env.tcase.run_cycles - 1000);
    expect_slots(2, '{0, 0}, '{0, 1}, 0, 0);
    expect_slots(3, '{0, 0}, '{0, 1}, 0, 0);
  endtask
endclass
