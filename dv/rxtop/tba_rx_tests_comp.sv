// ADC meters of the compression edge runs: zero input and a clipped antenna
class tba_rx_comp_tests;
  localparam longint CLEAR_AFTER_S0 = 4000;  // rx_edges.py METER_CLEAR_AFTER_S0
  localparam longint READ_BEFORE_END = 30000;  // rx_edges.py METER_READ_BEFORE_END
  localparam int POWER_LOG2 = 10;  // METER_CTRL reset value
  localparam longint CLIP_LEVEL = 32767;  // CLIP_LEVEL reset value
  localparam longint unsigned PEAK_MOST = 64'd2147483648;  // I = Q = -32768

  tba_rx_env         env;
  tba_rx_adc_samples samples;
  string             name;
  longint            s0;
  int                n_full_power;

  function new(tba_rx_env env, string name, longint s0);
    this.env = env;
    this.samples = new(env);
    this.name = name;
    this.s0 = s0;
  endfunction

  // Called by the dispatch after its own settings, before the start
  static task hook(tba_rx_env env, string name, longint s0);
    tba_rx_comp_tests t;
    if (!(name inside {"comp_zero", "comp_clip", "comp_clip_adc"})) return;
    t = new(env, name, s0);
    fork
      t.meters();
    join_none
  endtask

  // CLIPPED STRETCH
  // Middle of the lines of an antenna whose samples reach the clip level,
  // -1 when none does
  function longint clipped_middle(int a);
    longint first = -1;
    longint last = -1;
    for (longint k = 0; k < env.tcase.adc.size(); k++)
      if (samples.clips(k, a, CLIP_LEVEL)) begin
        if (first < 0) first = k;
        last = k;
      end
    return first < 0 ? -1 : (first + last) / 2;
  endfunction

  // PEAK, CLIP COUNT AND POWER OF EVERY ANTENNA
  // The meters keep their reset settings. Peak and clip are cleared after
  // the first frame start and read before the run end, and the power is
  // read in the middle of each clipped stretch and again at the end.
  task meters();
    longint cleared[4];
    longint middle[4];
    longint read_at = env.tcase.run_cycles - READ_BEFORE_END;
    int     hot = -1;
    while (!env.setup_done) @(negedge env.ctl.clk);
    expect_reg("METER_CTRL", tba_rx_pkg::RX_REG_METER_CTRL, POWER_LOG2);
    expect_reg("CLIP_LEVEL", tba_rx_pkg::RX_REG_CLIP_LEVEL, 32'(CLIP_LEVEL));
    for (int a = 0; a < 4; a++) begin
      middle[a] = clipped_middle(a);
      if (middle[a] >= 0) hot = a;
    end
    if (name != "comp_zero" && hot < 0) env.error("no antenna reaches the clip level, so the run shows nothing");
    if (name == "comp_zero" && hot >= 0) env.error("an antenna reaches the clip level in the zero run");

    env.wait_case(s0 + CLEAR_AFTER_S0);
    for (int a = 0; a < 4; a++) begin
      env.sw.write(samples.meter_reg(a, tba_pkg::METER_PEAK), 32'd1);
      cleared[a] = env.now();
      env.sw.write(samples.meter_reg(a, tba_pkg::METER_CLIP), 32'd1);
    end

    if (hot >= 0) begin
      env.wait_case(env.tcase.adc_first + 4 * middle[hot]);
      check_power(hot);
    end

    env.wait_case(read_at);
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
    end
    if (name != "comp_zero" && n_full_power == 0)
      env.error("no power window read was full of clipped samples, so the 48-bit power is untested near its top");
  endtask

  task expect_reg(string what, bit [11:0] addr, bit [31:0] want);
    bit [31:0] v;
    env.sw.read(addr, v);
    if (v != want) env.error($sformatf("%s reads %0d, expected the reset value %0d", what, v, want));
  endtask

  function void check_peak_clip(int a, longint clear_at, longint peak_at, bit [31:0] peak, longint clip_at,
                                bit [31:0] clip);
    longint unsigned peak_lo;
    int clip_lo;
    samples.check_peak_clip("comp", a, clear_at, peak_at, peak, clip_at, clip, CLIP_LEVEL, peak_lo, clip_lo);
    if (name != "comp_zero" && clip_lo > 0 && peak_lo != PEAK_MOST)
      env.error($sformatf("antenna %0d clips but no sample reaches I = Q = -32768, so the peak's top is untested", a));
  endfunction

  // Power: the sum over one window of 2^POWER_LOG2 consecutive samples that
  // ended within one window and SLACK samples before the read. A window of
  // clipped samples tests the power near its top.
  task check_power(int a);
    longint at;
    samples.check_power("comp", a, POWER_LOG2, at);
    if (samples.clipped_in_window(a, at, POWER_LOG2, CLIP_LEVEL) > (1 << POWER_LOG2) / 8) n_full_power++;
  endtask
endclass
