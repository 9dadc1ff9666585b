// Meter expectations from the ADC samples a case drives
class tba_rx_adc_samples;
  localparam longint SLACK = 16;  // samples of port-to-meter latency allowed either side

  tba_rx_env env;

  function new(tba_rx_env env);
    this.env = env;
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

  // POWER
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
