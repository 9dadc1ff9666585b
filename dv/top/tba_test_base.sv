class tba_test_base;
  tba_env env;
  longint length;

  function new(tba_env env);
    this.env = env;
  endfunction

  function longint cycles(longint dflt);
    longint v;
    if ($value$plusargs("cycles=%d", v)) return v;
    return dflt;
  endfunction

  // Posts every descriptor of the enabled carriers up to horizon in the background
  task post_rings(longint horizon, bit enabled[2] = '{1, 1});
    for (int c = 0; c < 2; c++)
      if (enabled[c]) begin
        automatic int cc = c;
        fork
          env.post_all(cc, horizon);
        join_none
      end
  endtask

  // Threshold in dB above the expected RMS of the sum of the enabled carriers.
  // With at_gain set each carrier is taken at its own gain, as the antennas see it.
  function bit [15:0] thresh_db(tba_cfg c, real db, bit at_gain = 0);
    real rms = 0.0;
    for (int k = 0; k < 2; k++)
      if (c.car_en[k]) begin
        int  shift = $countones(c.fft_shift[k]);
        real x = env.sw.amplitude * $sqrt(12.0 * c.n_rb[k]) / (2.0 ** shift);
        if (at_gain) x = x * c.gain[k] / 32768.0;
        rms += x * x;
      end
    return 16'($rtoi($sqrt(rms) * (10.0 ** (db / 20.0))));
  endfunction
endclass
