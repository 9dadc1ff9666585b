Interpolation
-------------

``tba_duc`` interpolates each stream by four with two half-band x2 filters
in series (HB1 to 61.44 Msps, HB2 to 122.88 Msps) and presents both carriers
of one antenna per cycle. The filters are shared by the eight streams, and
each stream keeps its own filter state.

Input and output
~~~~~~~~~~~~~~~~

- Input. ``i_beat`` carries stream s in the cycles with output time 2s
  modulo 16, as ``tba_cpw`` sends it, and the streams must follow in that
  rotation without gaps while they run.
- Output. ``o_beat`` is valid in every cycle once beats arrive, with
  ``ant`` = (out_time - DUC_LAT) mod 4. ``iq[c]`` carries stream 2a + c.
- Latency. Output sample m of antenna a (122.88 Msps samples counted from
  the frame start, m = 4n + j with n the 30.72 Msps index) is shown at
  out_time = 4m + a + DUC_LAT, with DUC_LAT = 150. The filters' group delay
  is inside DUC_LAT, so sample m is the centred (zero-phase) interpolated
  value.
- Gate and frame marker. ``gate[c]`` of output sample m is the gate of input
  sample floor(m / 4) of stream 2a + c. ``sof`` is set on output samples
  m = 4n with input sof on sample n (sample 0 of every frame).
- ``i_lock`` clears all filter state, so the output after a lock depends only
  on input from that lock on. A missing input beat drops ``o_beat.valid``
  until beats resume.

Filters
~~~~~~~

Both filters are symmetric half-bands whose taps are integers over 2^18.
Every second tap is zero, and the centre tap is 2^17 (one half).

======  ====  ==================================================================
Filter  Taps  Integer list over 2^18
======  ====  ==================================================================
HB1     23    -181, 0, 1002, 0, -3386, 0, 9016, 0, -22407, 0, 81486, 131072,
              81486, 0, -22407, 0, 9016, 0, -3386, 0, 1002, 0, -181
HB2     11    2008, 0, -14067, 0, 77601, 131072, 77601, 0, -14067, 0, 2008
======  ====  ==================================================================

=====================  ======================  ======================
Figure                 HB1 (at 61.44 Msps)     HB2 (at 122.88 Msps)
=====================  ======================  ======================
passband               0 to 9 MHz              0 to 9 MHz
passband ripple        0.00094 dB peak-peak    0.00091 dB peak-peak
stopband               from 21.72 MHz          from 52.44 MHz
stopband attenuation   78.8 dB                 78.9 dB
DC gain error          -0.0004 dB              +0.0004 dB
group delay            11 samples (88 cycles)  5 samples (20 cycles)
=====================  ======================  ======================

With h the integer list divided by 2^18, each filter is exactly
``scipy.signal.resample_poly(x, 2, 1, window=h)``. resample_poly multiplies
the window by up = 2, so the even outputs copy the input (centre tap 1.0) and
the odd outputs apply the doubled odd taps, whose sum is one within 5 x 10^-5.
resample_poly also removes the filter delay, so its output y[m] is the centred
value the latency contract refers to. The whole chain is
``resample_poly(resample_poly(x, 2, 1, window=h1), 2, 1, window=h2)``, with x
and y in units of the s2.13 LSB.

Precision
~~~~~~~~~

- HB1 keeps its outputs with three more fraction bits than the input (20-bit
  s3.16), rounded half up. HB2 rounds its outputs to s2.13 half up and
  saturates them to 16 bits.
- The error against the real-arithmetic model of the same coefficients is at
  most 0.59 LSB per output sample (0.5 from the final rounding, 0.09 from
  HB1's rounding through HB2).
- Measured with complex noise at -15.3 dBFS rms on all eight streams, the
  added noise is -85.4 dBc.
- ``o_evt.sat_duc`` is raised for each HB2 step (two output samples of one
  stream) in which either sample saturated in I or Q.
