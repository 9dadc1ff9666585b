// Release runs of several frames: full load, TDD with format 4, formats 2 and 3
class tba_rx_rel_tests;
  localparam int LATENCY_MOST = 983;  // 2 us of write latency
  localparam int STALL_MOST = 983;
  localparam longint STALL_GAP_LEAST = 5000;
  localparam longint STALL_GAP_MOST = 60000;

  tba_rx_env env;
  string     name;
  int        n_stalls;

  function new(tba_rx_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_rel_tests t;
    if (!(name inside {"fdd_full20", "tdd_uppts_f4", "prach23_both"})) return;
    t = new(env, name);
    t.configure();
    fork
      t.stalls();
    join_none
  endtask

  // BUS SETTINGS
  function void configure();
    env.ddr.lat_min = $urandom_range(100, 4);
    env.ddr.lat_max = LATENCY_MOST;
    env.ddr.aw_ready_pct = $urandom_range(90, 50);
    env.ddr.w_ready_pct = $urandom_range(90, 50);
    env.ddr.b_valid_pct = $urandom_range(100, 60);
    $display("[rel] %s: write latency %0d to %0d, AWREADY %0d %%, WREADY %0d %%, BVALID %0d %%, stalls up to %0d",
             name, env.ddr.lat_min, env.ddr.lat_max, env.ddr.aw_ready_pct, env.ddr.w_ready_pct,
             env.ddr.b_valid_pct, STALL_MOST);
  endfunction

  // AW AND W STALLS
  // AWREADY and WREADY low for up to 2 us at random gaps over the whole run
  task stalls();
    longint stalled = 0;
    while (env.t0 < 0) @(negedge env.ctl.clk);
    forever begin
      longint at = env.now() + longint'($urandom_range(STALL_GAP_MOST, STALL_GAP_LEAST));
      int     len = $urandom_range(STALL_MOST, 1);
      if (at + len >= env.tcase.run_cycles) break;
      env.wait_case(at);
      env.ddr.stall_from = env.ctl.cycle + 1;
      env.ddr.stall_to = env.ddr.stall_from + len;
      n_stalls++;
      stalled += len;
      env.wait_case(env.now() + len + 1);
    end
    $display("[rel] cycle %0d: %0d stalls of AW and W, %0d cycles in all", env.now(), n_stalls, stalled);
  endtask
endclass
