class tba_rx_meter_tests;
  localparam int METER_LOG2 = 8;  // power window of 256 samples
  localparam bit [31:0] CLIP_LEVEL = 32'd20000;
  localparam longint CLEAR_AT = 10000;  // after the first frame start
  localparam longint READ_AT = 60000;

  tba_rx_env         env;
  tba_rx_adc_samples samples;
  string             name;
  longint            s0;

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.samples = new(env);
    this.name = name;
    this.s0 = s0;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_meter_tests t;
    if (name != "meters") return;
    t = new(env, name, s0);
    fork
      t.meters();
    join_none
  endtask

  // PEAK, CLIP COUNT AND POWER OF EVERY ANTENNA
  // The clip level and power window are written after the setup, before
  // the first frame start, so the lock's commit takes them. Peak and clip
  // are cleared, read 50,000 cycles later and checked against the samples
  // driven in between, within a latency of SLACK samples at either end. The
  // power must equal the sum over one window of 2^METER_LOG2 consecutive
  // samples that ended within one window and SLACK samples before the read.
  task meters();
    longint cleared[4];
    int     n_clipped = 0;
    while (!env.setup_done) @(negedge env.ctl.clk);
    if (env.now() >= s0 - 200) begin
      env.error($sformatf("setup ended in cycle %0d, too late to set the meters before the frame start %0d", env.now(),
                          s0));
      return;
    end
    env.sw.write(tba_rx_pkg::RX_REG_METER_CTRL, METER_LOG2);
    env.sw.write(tba_rx_pkg::RX_REG_CLIP_LEVEL, CLIP_LEVEL);
    expect_reg("METER_CTRL", tba_rx_pkg::RX_REG_METER_CTRL, METER_LOG2);
    expect_reg("CLIP_LEVEL", tba_rx_pkg::RX_REG_CLIP_LEVEL, CLIP_LEVEL);
    if (env.now() >= s0) env.error($sformatf("meter settings written in cycle %0d, after the frame start %0d", env.now(), s0));

    env.wait_case(s0 + CLEAR_AT);
    for (int a = 0; a < 4; a++) begin
      env.sw.write(samples.meter_reg(a, tba_pkg::METER_PEAK), 32'd1);
      cleared[a] = env.now();
      env.sw.write(samples.meter_reg(a, tba_pkg::METER_CLIP), 32'd1);
    end

    env.wait_case(s0 + READ_AT);
    for (int a = 0; a < 4; a++) begin
      bit [31:0] peak;
      bit [31:0] clip;
      longint    peak_at;
      longint    clip_at;
      env.sw.read(samples.meter_reg(a, tba_pkg::METER_PEAK), peak);
      peak_at = env.sw.bus.last_ar - env.t0;
      env.sw.read(samples.meter_reg(a, tba_pkg::METER_CLIP), clip);
      clip_at = env.sw.bus.last_ar - env.t0;
      check_peak_clip(a, cleared[a], peak_at, peak, clip_at, clip);
      check_power(a);
      n_clipped += clip;
    end
    if (n_clipped == 0) env.error("no sample reached the clip level, so the clip counts show nothing");
  endtask

  task expect_reg(string what, bit [11:0] addr, bit [31:0] want);
    bit [31:0] v;
    env.sw.read(addr, v);
    if (v != want) env.error($sformatf("%s reads %0d, expected %0d", what, v, want));
  endtask

  function void check_peak_clip(int a, longint clear_at, longint peak_at, bit [31:0] peak, longint clip_at,
                                bit [31:0] clip);
    longint unsigned peak_lo;
    int clip_lo;
    samples.check_peak_clip("meter", a, clear_at, peak_at, peak, clip_at, clip, longint'(CLIP_LEVEL), peak_lo, clip_lo);
  endfunction

  task check_power(int a);
    longint at;
    samples.check_power("meter", a, METER_LOG2, at);
  endtask
endclass
