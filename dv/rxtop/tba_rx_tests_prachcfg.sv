// PRACH settings at their edges: the jobs of each carrier against occasions listed from the occasion rule.
class tba_rx_prachcfg_tests;
  localparam longint TS = 16;  // cycles per Ts
  localparam longint SUBFRAME_TS = 30720;
  localparam longint SHORT_START_TS = SUBFRAME_TS - 4832;  // format 4 in its S subframe
  localparam longint PUSH_SLACK = 10000;  // last sequence sample to the last job, with the DDC latency
  localparam bit [31:0] PRACH_CTRL_MASK = 32'h03FF_001F;
  localparam bit [31:0] PRACH_SHIFT_MASK = 32'h0000_07FF;

  typedef struct {
    int car;
    int frame;
    int subframe;
    int format;
  } occasion_t;

  tba_rx_env env;
  string     name;
  longint    s0;
  int        sfn_init;
  occasion_t plan[$];
  int        cp_ts[5] = '{3168, 21024, 6240, 21024, 448};

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.name = name;
    this.s0 = s0;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_prachcfg_tests t;
    if (name.len() < 9 || name.substr(0, 8) != "prach_cfg") return;
    t = new(env, name, s0);
    if (!t.make_plan()) return;
    tba_rx_watch_pkg::on = 1;
    fork
      t.actions();
    join_none
  endtask

  // SETTINGS OF THE RUN LINE
  function bit need(string key, int want);
    return env.need(name, key, want);
  endfunction

  function void add(int car, int frame, int subframe, int format);
    plan.push_back('{car: car, frame: frame, subframe: subframe, format: format});
  endfunction

  // EXPECTED OCCASIONS
  // Listed by hand from the occasion rule for the settings that each run
  // line fixes. Occasions after the end of the run may be listed, they are
  // only required once their jobs are due.
  function bit make_plan();
    bit ok = 1;
    int u_subframes[6] = '{1, 3, 4, 7, 8, 9};
    if (name != "prach_cfg_caroff") ok &= need("en0", 1) && need("en1", 1);
    case (name)
      // enable bit clear, every other setting would give an occasion in every subframe
      "prach_cfg_off": begin
        ok &= need("prach_en0", 0) && need("prach_format0", 0) && need("prach_mask0", 'h3FF);
        ok &= need("prach_format1", 0) && need("prach_mask1", 1);
        add(1, 0, 0, 0);
      end
      // enabled with an empty subframe mask
      "prach_cfg_mask0": begin
        ok &= need("prach_format0", 0) && need("prach_mask0", 0);
        ok &= need("prach_format1", 2) && need("prach_mask1", 1);
        add(1, 0, 0, 2);
      end
      // PRACH enabled on a disabled carrier
      "prach_cfg_caroff": begin
        ok &= need("en0", 0) && need("en1", 1) && need("prach_format0", 0) && need("prach_mask0", 'h3FF);
        ok &= need("prach_format1", 0) && need("prach_mask1", 1);
        add(1, 0, 0, 0);
      end
      // formats above 4 enter the frame bank disabled
      "prach_cfg_fmt7": begin
        ok &= need("prach_format0", 7) && need("prach_mask0", 'h3FF);
        ok &= need("prach_format1", 1) && need("prach_mask1", 1);
        add(1, 0, 0, 1);
      end
      "prach_cfg_fmt5": begin
        ok &= need("prach_format0", 3) && need("prach_mask0", 1);
        ok &= need("prach_format1", 5) && need("prach_mask1", 'h3FF);
        add(0, 0, 0, 3);
      end
      "prach_cfg_shift0": begin
        ok &= need("prach_format0", 0) && need("prach_mask0", 1) && need("prach_shift0", 0);
        ok &= need("prach_format1", 6) && need("prach_mask1", 'h3FF);
        add(0, 0, 0, 0);
      end
      // FDD has no S subframe, so format 4 has no occasion
      "prach_cfg_f4fdd": begin
        ok &= need("tdd_pattern", 'hAAAAA) && need("prach_format0", 4) && need("prach_mask0", 'h3FF);
        ok &= need("prach_format1", 0) && need("prach_mask1", 'h201);
        add(1, 0, 0, 0);
        add(1, 0, 9, 0);
      end
      // UpPTS of one symbol: no format 4 occasion, and formats 0 to 3 only in U
      // subframes (pattern value 3 counts as U). The S subframe comes first and
      // the value 3 subframe second, so that both are due within a short run.
      "prach_cfg_f4up1": begin
        ok &= need("tdd_pattern", 'hA928D) && need("uppts", 1);
        ok &= need("prach_format0", 4) && need("prach_mask0", 'h3FF);
        ok &= need("prach_format1", 0) && need("prach_mask1", 'h3FF);
        foreach (u_subframes[k]) add(1, 0, u_subframes[k], 0);
      end
      // format 4 in S subframes of extended CP on carrier 0, normal CP on carrier 1
      "prach_cfg_f4ecp": begin
        ok &= need("tdd_pattern", 'hA92A4) && need("uppts", 2);
        ok &= need("prach_format0", 4) && need("prach_mask0", 'h042) && need("cp_mask0", 'h042);
        ok &= need("prach_format1", 4) && need("prach_mask1", 'h042) && need("cp_mask1", 0);
        for (int c = 0; c < 2; c++) begin
          add(c, 0, 1, 4);
          add(c, 0, 6, 4);
        end
      end
      // even frames only across SFN 1023 to 0
      "prach_cfg_even": begin
        ok &= need("sfn_init", 1023) && need("tdd_pattern", 'hAAAAA);
        ok &= need("prach_format0", 0) && need("prach_mask0", 'h3FF) && need("prach_even0", 1);
        ok &= need("prach_format1", 0) && need("prach_mask1", 'h3FF) && need("prach_even1", 0);
        for (int sf = 0; sf < 10; sf++) begin
          add(0, 1, sf, 0);
          add(1, 0, sf, 0);
          add(1, 1, sf, 0);
        end
      end
      // even frames only from SFN 1022 to 1023, carrier 1 in subframe 0 of both
      "prach_cfg_even_odd": begin
        ok &= need("sfn_init", 1022) && need("tdd_pattern", 'hAAAAA);
        ok &= need("prach_format0", 0) && need("prach_mask0", 'h3FF) && need("prach_even0", 1);
        ok &= need("prach_format1", 0) && need("prach_mask1", 1) && need("prach_even1", 0);
        for (int sf = 0; sf < 10; sf++) add(0, 0, sf, 0);
        add(1, 0, 0, 0);
        add(1, 1, 0, 0);
      end
      default: begin
        env.error($sformatf("%s: no occasion list for this run", name));
        ok = 0;
      end
    endcase
    return ok;
  endfunction

  task actions();
    while (env.t0 < 0) @(negedge env.ctl.clk);
    foreach (env.tcase.regs[i])
      if (env.tcase.regs[i].at < 0 && env.tcase.regs[i].addr == tba_rx_pkg::RX_REG_SFN_INIT)
        sfn_init = int'(env.tcase.regs[i].data);
    env.wait_case(s0);
    read_back();
    env.wait_case(env.tcase.run_cycles - 1000);
    check_jobs(env.tcase.run_cycles - 1000);
  endtask

  // SHADOW READ-BACK
  // A shadow register reads back as written, a format above 4 included, and
  // bits outside its fields read 0
  task read_back();
    for (int c = 0; c < 2; c++) begin
      bit [11:0] base = tba_rx_pkg::RX_REG_CAR_BASE + 12'(c) * tba_rx_pkg::RX_REG_CAR_STRIDE;
      check_reg($sformatf("PRACH_CTRL of carrier %0d", c), base + tba_rx_pkg::RX_CAR_PRACH_CTRL, PRACH_CTRL_MASK);
      check_reg($sformatf("PRACH_NCO of carrier %0d", c), base + tba_rx_pkg::RX_CAR_PRACH_NCO, 32'hFFFF_FFFF);
      check_reg($sformatf("PRACH_SHIFT of carrier %0d", c), base + tba_rx_pkg::RX_CAR_PRACH_SHIFT, PRACH_SHIFT_MASK);
    end
  endtask

  task check_reg(string what, bit [11:0] addr, bit [31:0] mask);
    bit [31:0] want = 0;
    bit [31:0] v;
    foreach (env.tcase.regs[i]) if (env.tcase.regs[i].addr == addr) want = env.tcase.regs[i].data & mask;
    env.sw.read(addr, v);
    if (v != want) env.error($sformatf("%s reads %h, its fields were written %h", what, v, want));
    else $display("[prachcfg] %s reads %h, its fields as written", what, v);
  endtask

  // JOBS
  function longint last_sample(occasion_t o, int rep);
    longint start = (o.format == 4) ? SUBFRAME_TS * o.subframe + SHORT_START_TS : SUBFRAME_TS * o.subframe;
    longint seq = (o.format == 4) ? 4096 : 24576;
    return s0 + tba_pkg::FRAME_CYC * o.frame + TS * (start + cp_ts[o.format] + seq * (rep + 1) - 1);
  endfunction

  function int reps_of(int format);
    return (format == 2 || format == 3) ? 2 : 1;
  endfunction

  // Every PRACH job names a listed occasion and repetition, and every listed
  // repetition that is due has exactly one job on each of its carrier's streams
  function void check_jobs(longint at);
    int seen[$];  // per plan entry and repetition, a bit per stream
    int due = 0;
    int jobs = 0;
    foreach (plan[k]) begin
      seen.push_back(0);
      seen.push_back(0);
    end
    foreach (tba_rx_watch_pkg::pushes[i]) begin
      tba_rx_watch_pkg::rx_job_note_t n = tba_rx_watch_pkg::pushes[i];
      int found = -1;
      int car = n.stream % 2;
      if (!n.prach) continue;
      jobs++;
      foreach (plan[k])
        if (plan[k].car == car && (sfn_init + plan[k].frame) % 1024 == n.sfn && plan[k].subframe == n.subframe &&
            n.symbol < reps_of(plan[k].format))
          found = k;
      if (found < 0) begin
        env.error($sformatf("PRACH job of stream %0d SFN %0d subframe %0d repetition %0d in cycle %0d: no occasion expected",
                            n.stream, n.sfn, n.subframe, n.symbol, n.cycle));
        continue;
      end
      if (seen[2*found+n.symbol][n.stream])
        env.error($sformatf("PRACH job of stream %0d SFN %0d subframe %0d repetition %0d pushed twice", n.stream, n.sfn,
                            n.subframe, n.symbol));
      seen[2*found+n.symbol][n.stream] = 1;
    end
    foreach (plan[k])
      for (int r = 0; r < reps_of(plan[k].format); r++) begin
        int want = 0;
        for (int a = 0; a < 4; a++) want[2*a+plan[k].car] = 1;
        if (last_sample(plan[k], r) + PUSH_SLACK > at) continue;
        due++;
        if (seen[2*k+r] != want)
          env.error($sformatf("carrier %0d frame %0d subframe %0d format %0d repetition %0d: jobs on streams %b, expected %b",
                              plan[k].car, plan[k].frame, plan[k].subframe, plan[k].format, r, seen[2*k+r][7:0],
                              want[7:0]));
      end
    if (due == 0) env.error("no listed PRACH repetition is due within the run");
    $display("[prachcfg] cycle %0d: %0d PRACH jobs, %0d listed repetitions due, SFN of frame 0 %0d", env.now(), jobs,
             due, sfn_init);
  endfunction
endclass
