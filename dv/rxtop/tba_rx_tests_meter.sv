class tba_rx_meter_tests;
  localparam int METER_LOG2 = 8;  // power window of 256 samples
  localparam bit [31:0] CLIP_LEVEL = 32'd20000;
  localparam longint CLEAR_AT = 10000;  // after the first frame start
  localparam longint READ_AT = 60000;
  localparam longint SLACK = tba_rx_adc_samples::SLACK;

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

  function bit [11:0] meter_reg(int a, bit [11:0] offset);
    return tba_rx_pkg::RX_REG_METER_BASE + 12'(16 * a) + offset;
  endfunction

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
      env.sw.write(meter_reg(a, tba_pkg::METER_PEAK), 32'd1);
      cleared[a] = env.now();
      env.sw.write(meter_reg(a, tba_pkg::METER_CLIP), 32'd1);
    end

    env.wait_case(s0 + READ_AT);
    for (int a = 0; a < 4; a++) begin
      bit [31:0] peak;
      bit [31:0] clip;
      longint    peak_at;
      longint    clip_at;
      env.sw.read(meter_reg(a, tba_pkg::METER_PEAK), peak);
      peak_at = env.sw.bus.last_ar - env.t0;
      env.sw.read(meter_reg(a, tba_pkg::METER_CLIP), clip);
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
    longint unsigned peak_hi;
    int clip_lo;
    int clip_hi;
    samples.peak_bounds(a, clear_at, peak_at, peak_lo, peak_hi);
    samples.clip_bounds(a, clear_at, clip_at, longint'(CLIP_LEVEL), clip_lo, clip_hi);
    if (peak < peak_lo || peak > peak_hi)
      env.error($sformatf("antenna %0d peak %0d, the samples since the clear give %0d to %0d", a, peak, peak_lo,
                          peak_hi));
    if (clip < clip_lo || clip > clip_hi)
      env.error($sformatf("antenna %0d clip count %0d, the samples since the clear give %0d to %0d", a, clip, clip_lo,
                          clip_hi));
    $display("[meter] antenna %0d: peak %0d (%0d to %0d), clip count %0d (%0d to %0d)", a, peak, peak_lo, peak_hi, clip,
             clip_lo, clip_hi);
  endfunction

  task check_power(int a);
    bit [31:0] hi;
    bit [31:0] lo;
    bit [31:0] again;
    longint    at;
    longint unsigned power;
    int        found;
    env.sw.read(meter_reg(a, tba_pkg::METER_POWER_HI), hi);
    forever begin
      env.sw.read(meter_reg(a, tba_pkg::METER_POWER_LO), lo);
      at = env.sw.bus.last_ar - env.t0;
      env.sw.read(meter_reg(a, tba_pkg::METER_POWER_HI), again);
      if (again == hi) break;
      hi = again;
    end
    power = {hi[15:0], lo};
    found = samples.power_window_end(a, at, METER_LOG2, power);
    if (found < 0)
      env.error($sformatf("antenna %0d power %0d matches no window of %0d samples ending %0d to %0d samples before the read",
                          a, power, 1 << METER_LOG2, -SLACK, (1 << METER_LOG2) + SLACK));
    else
      $display("[meter] antenna %0d: power %0d, the window that ends %0d samples before the read", a, power, found);
  endtask
endclass
