// Meter expectations from the ADC samples a case drives
class tba_rx_adc_samples;
  localparam longint SLACK = 16;  // samples of port-to-meter latency allowed either side

  tba_rx_env env;

  function new(tba_rx_env env);
    this.env = env;
  endfunction

  function bit [11:0] meter_reg(int a, bit [11:0] offset);
    return tba_rx_pkg::RX_REG_METER_BASE + 12'(16 * a) + offset;
  endfunction

  // ADC line taken in case cycle c, and its sample of antenna a
  function longint line_at(longint c);
    return (c - env.tcase.adc_first) / 4;
  endfunction

  function longint part(longint k, int a, bit q);
    bit [127:0] w;
    if (k < 0 || k >= env.tcase.adc.size() || env.tcase.skip.exists(int'(k))) return 0;
    w = env.tcase.adc[k];
    return q ? longint'($signed(w[32*a+16+:16])) : longint'($signed(w[32*a+:16]));
  endfunction

  function longint unsigned mag2(longint k, int a);
    longint i = part(k, a, 0);
    longint q = part(k, a, 1);
    return longint'(i * i + q * q);
  endfunction

  function bit clips(longint k, int a, longint level);
    longint i = part(k, a, 0);
    longint q = part(k, a, 1);
    return (i < 0 ? -i : i) >= level || (q < 0 ? -q : q) >= level;
  endfunction

  // PEAK AND CLIP COUNT
  // Bounds from the samples between the clear and each read, SLACK samples
  // either side: the low bound counts only the samples surely inside.
  function void peak_bounds(int a, longint clear_at, longint read_at, output longint unsigned low,
                            output longint unsigned high);
    low = 0;
    high = 0;
    for (longint k = line_at(clear_at) - SLACK; k <= line_at(read_at) + SLACK; k++) begin
      bit inner = k >= line_at(clear_at) + SLACK && k <= line_at(read_at) - SLACK;
      if (mag2(k, a) > high) high = mag2(k, a);
      if (inner && mag2(k, a) > low) low = mag2(k, a);
    end
  endfunction

  function void clip_bounds(int a, longint clear_at, longint read_at, longint level, output int low, output int high);
    low = 0;
    high = 0;
    for (longint k = line_at(clear_at) - SLACK; k <= line_at(read_at) + SLACK; k++) begin
      bit inner = k >= line_at(clear_at) + SLACK && k <= line_at(read_at) - SLACK;
      if (clips(k, a, level)) begin
        high++;
        if (inner) low++;
      end
    end
  endfunction

  // Peak and clip count read after a clear, against the bounds; returns
  // the low bounds for a test's own checks
  function void check_peak_clip(string tag, int a, longint clear_at, longint peak_at, bit [31:0] peak,
                                longint clip_at, bit [31:0] clip, longint level,
                                output longint unsigned peak_lo, output int clip_lo);
    longint unsigned peak_hi;
    int clip_hi;
    peak_bounds(a, clear_at, peak_at, peak_lo, peak_hi);
    clip_bounds(a, clear_at, clip_at, level, clip_lo, clip_hi);
    if (peak < peak_lo || peak > peak_hi)
      env.error($sformatf("antenna %0d peak %0d, the samples since the clear give %0d to %0d", a, peak, peak_lo,
                          peak_hi));
    if (clip < clip_lo || clip > clip_hi)
      env.error($sformatf("antenna %0d clip count %0d, the samples since the clear give %0d to %0d", a, clip, clip_lo,
                          clip_hi));
    $display("[%s] antenna %0d: peak %0d (%0d to %0d), clip count %0d (%0d to %0d)", tag, a, peak, peak_lo, peak_hi,
             clip, clip_lo, clip_hi);
  endfunction

  // POWER
  // The 48-bit power of antenna a through the software model, HI read again
  // until it holds, against every window that ended near the read; returns
  // the case cycle of the LO read
  task check_power(string tag, int a, int log2, output longint at);
    bit [31:0] hi;
    bit [31:0] lo;
    bit [31:0] again;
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
    found = power_window_end(a, at, log2, power);
    if (found < 0)
      env.error($sformatf("antenna %0d power %0d matches no window of %0d samples ending %0d to %0d samples before the read",
                          a, power, 1 << log2, -SLACK, (1 << log2) + SLACK));
    else
      $display("[%s] antenna %0d: power %0d (HI %h), the window that ends %0d samples before the read", tag, a, power,
               hi[15:0], found);
  endtask

  // Samples before the read at which a window of 2^log2 samples whose sum is
  // power ends, searched from SLACK after the read to one window and SLACK
  // before it; -1 when no such window ends there
  function int power_window_end(int a, longint read_at, int log2, longint unsigned power);
    longint window = longint'(1) << log2;
    longint last = line_at(read_at) + SLACK;
    longint first = line_at(read_at) - window - SLACK;
    longint unsigned sum = 0;
    for (longint k = first - window + 1; k <= first; k++) sum += mag2(k, a);
    for (longint e = first; e <= last; e++) begin
      if (e > first) sum = sum + mag2(e, a) - mag2(e - window, a);
      if (sum == power) return int'(line_at(read_at) - e);
    end
    return -1;
  endfunction

  // Clipped samples of the window of 2^log2 samples that ends one window and
  // SLACK samples before the read
  function int clipped_in_window(int a, longint read_at, int log2, longint level);
    longint window = longint'(1) << log2;
    longint first = line_at(read_at) - window - SLACK;
    int     n = 0;
    for (longint k = first - window + 1; k <= first; k++) n += clips(k, a, level);
    return n;
  endfunction
endclass
