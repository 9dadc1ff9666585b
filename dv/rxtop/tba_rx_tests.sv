class tba_rx_tests;
  localparam longint SYMBOL_CYCLES = 16 * 2192;

  // Pool high-water mark in the worst case of the pool size table: PRACH
  // formats 2 or 3 finishing on all eight streams just after the windows of
  // aligned carriers, and FFT_ADV rising by 127 at that frame start. The
  // count reaches exactly this at part 1 of the next windows, with or
  // without the write stop.
  localparam int POOL_WORST_LEAST = 113;
  localparam int POOL_WORST_MOST = 113;

  // Pool high-water mark of aligned carriers at full load with write
  // back-pressure and no PRACH, from the pool size table of the interface
  // specification (receive pool, windows and job queue)
  localparam int POOL_HIGH_LEAST = 69;
  localparam int POOL_HIGH_MOST = 69;

  tba_rx_env env;
  string     name;
  longint    s0;  // first frame start of the first lock, case cycles
  tba_rx_tests_pool pool;

  function new(tba_rx_env env);
    this.env = env;
    pool = new(env);
  endfunction

  function int pick(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  // First frame start from the first pulse and the setup writes
  function longint first_s0();
    longint adv = 0;
    longint c;
    foreach (env.tcase.regs[i])
      if (env.tcase.regs[i].at < 0 && env.tcase.regs[i].addr == tba_rx_pkg::RX_REG_ADVANCE) adv = env.tcase.regs[i].data;
    c = env.tcase.pulses[0] + tba_pkg::FRAME_CYC - adv;
    while (c % 4 != env.tcase.adc_first % 4) c++;
    return c;
  endfunction

  // BUS SETTINGS
  function void ddr_random();
    env.ddr.lat_min = pick(4, 100);
    env.ddr.lat_max = pick(env.ddr.lat_min + 100, 983);
    env.ddr.aw_ready_pct = pick(50, 100);
    env.ddr.w_ready_pct = pick(50, 100);
    env.ddr.b_valid_pct = pick(60, 100);
    env.sw.poll_cycles = pick(800, 3000);
    env.bus.stall_pct = pick(0, 40);
  endfunction

  function void ddr_light();
    env.ddr.lat_min = 20;
    env.ddr.lat_max = 200;
    env.ddr.aw_ready_pct = 90;
    env.ddr.w_ready_pct = 90;
    env.ddr.b_valid_pct = 90;
  endfunction

  function void ddr_heavy();
    env.ddr.lat_min = pick(400, 900);
    env.ddr.lat_max = 983;
    env.ddr.aw_ready_pct = pick(20, 40);
    env.ddr.w_ready_pct = pick(20, 40);
    env.ddr.b_valid_pct = pick(40, 70);
  endfunction

  function void configure();
    env.sb.publish_margin = env.tcase.latency_margin;
    env.sb.lat_hi = env.tcase.latency_margin;
    env.model.lat_max = env.tcase.latency_margin;
    env.model.lat_prach = env.tcase.prach_margin;
    case (name)
      "smoke": ddr_light();
      "crand": begin
        ddr_random();
        env.sw.use_irq = pick(0, 1);
        if (pick(0, 1)) env.sw.cons_period[0] = pick(0, 30000);
        if (pick(0, 1)) env.sw.cons_period[1] = pick(0, 30000);
      end
      "cp_change", "pool_high": ddr_heavy();
      "pool_worst": pool.configure();
      "ring_full": begin
        ddr_random();
        env.sw.hold[0] = 1;
        env.sw.cons_period[0] = 2 * SYMBOL_CYCLES;
      end
      "slverr_data": begin
        ddr_random();
        env.ddr.err_data.push_back(pick(1, 40));
      end
      "slverr_hdr": begin
        ddr_random();
        env.ddr.err_hdr.push_back(pick(0, 3));
        env.sw.restart_delay = pick(2000, 30000);
      end
      "overrun": begin
        ddr_random();
        env.sb.lost_allowed = 1;
        env.sb.refuse_allowed = 1;
      end
      "relock": begin
        ddr_random();
        env.need_busy_relock = 1;
      end
      "reset_mid": begin
        ddr_random();
        env.need_busy_reset = 1;
        env.ddr.lat_min = 600;
        env.ddr.lat_max = 983;
      end
      default: ddr_random();
    endcase
    $display("[test] %s: write latency %0d to %0d, AWREADY %0d %%, WREADY %0d %%, BVALID %0d %%, poll every %0d",
             name, env.ddr.lat_min, env.ddr.lat_max, env.ddr.aw_ready_pct, env.ddr.w_ready_pct, env.ddr.b_valid_pct,
             env.sw.poll_cycles);
  endfunction

  // ACTIONS DURING THE RUN
  task actions();
    case (name)
      "crand": begin
        // a stray pulse while locked counts a pulse error and moves nothing
        if (pick(0, 1)) begin
          longint at = s0 + pick(1000, 60000);
          env.pulse.add(env.t0 + at);
          $display("[test] stray frame pulse in cycle %0d", at);
        end
      end
      "ring_full": begin
        // consumer stopped until the ring has been full for a few symbols, then slow, then fast
        longint resume = s0 + SYMBOL_CYCLES * longint'(env.sw.slots[0] + 3) + SYMBOL_CYCLES / 2;
        env.wait_case(resume);
        $display("[test] cycle %0d: consumer of ring 0 resumes, one slot per %0d cycles", env.now(),
                 env.sw.cons_period[0]);
        env.sw.hold[0] = 0;
        env.wait_case(resume + 3 * SYMBOL_CYCLES);
        env.sw.cons_period[0] = 0;
      end
      "overrun": begin
        longint from = s0 + SYMBOL_CYCLES;
        longint len = 50000;  // the pool runs out after about one and a half symbols
        void'($value$plusargs("stall=%d", len));
        env.ddr.stall_from = env.t0 + from;
        env.ddr.stall_to = env.t0 + from + len;
        // Windows lose antennas, and records are refused, while the pool is
        // held and until the backlog has drained. At the end of the stall at
        // most 23 jobs are in the block (16 queued, the scheduler's output, the
        // FFT, its four done jobs and the packer's). It clears a job every
        // 2,183 cycles or faster, and two symbol ends (16 jobs) can fall in one
        // symbol time, so two symbol times later at most 15 remain at a
        // decision, eight of them queued, which admits both carriers.
        env.sb.lost_from = from;
        env.sb.lost_to = from + len + 2 * SYMBOL_CYCLES;
        env.sb.refuse_from = from;
        env.sb.refuse_to = from + len + 2 * SYMBOL_CYCLES;
        env.model.stall_from = from;
        env.model.stall_settled = from + len + 2 * SYMBOL_CYCLES;
        env.model.stall_slack = len + 2 * SYMBOL_CYCLES;
        $display("[test] AWREADY and WREADY low in cycles %0d to %0d", from, from + len);
      end
      default: ;
    endcase
  endtask

  task run(string test);
    name = test;
    if (!env.load()) begin
      env.summary(name);
      return;
    end
    s0 = first_s0();
    configure();
    tba_rx_prach_tests::hook(env, name, s0);
    tba_rx_tail_tests::hook(env, name, s0);
    tba_rx_ring_tests::hook(env, name, s0);
    tba_rx_meter_tests::hook(env, name, s0);
    tba_rx_rel_tests::hook(env, name, s0);
    tba_rx_comp_tests::hook(env, name, s0);
    tba_rx_bus_tests::hook(env, name, s0);
    tba_rx_regs_tests::hook(env, name, s0);
    tba_rx_prachcfg_tests::hook(env, name, s0);
    tba_rx_win_tests::hook(env, name, s0);
    tba_rx_commit_tests::hook(env, name, s0);
    watchdog_at = env.tcase.run_cycles + 400_000;
    env.start();
    fork
      actions();
    join_none
    env.wait_case(env.tcase.run_cycles);
    if (name == "pool_worst") pool.check(POOL_WORST_LEAST, POOL_WORST_MOST);
    env.finish(name, name == "pool_high" ? POOL_HIGH_LEAST : -1, POOL_HIGH_MOST);
  endtask
endclass
