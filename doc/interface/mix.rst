Mixer, gain, carrier sum and antenna delay
------------------------------------------

``tba_mix`` shifts each carrier to its place in the 122.88 Msps band with its
own NCO, scales each stream by its gain, adds the two carriers of an antenna
and delays the antenna by a whole number of samples. It takes one
``duc_beat_t`` per cycle (both carriers of one antenna) and sends one
``ant_beat_t`` per cycle, antennas in turn.

Timing
~~~~~~

- Sample m of antenna a, shown at out_time 4m + a + DUC_LAT at the input,
  leaves at out_time 4(m + d) + a + DUC_LAT + MIX_LAT, with MIX_LAT = 16 and
  d the antenna's delay (``ant_delay[a]``, 0 to 63 samples).
- ``gate``, ``sof`` and ``valid`` travel with the sample through the delay.
  The output gate is the OR of the two carrier gates.
- The unit derives its sample slots from the beats. ``i_lock`` restarts the
  slot count, and the first valid beat after it is sample slot 0.

NCO
~~~

Each carrier has one 32-bit phase accumulator shared by its four antennas.
The carrier's contribution is x e^(j 2 pi phase / 2^32).

- ``i_lock`` clears the accumulator, and it holds zero until antenna 0 of the
  first frame marker reaches the mixer. Sample 0 of that frame has phase 0.
  Samples before it (normally gated off) also use phase 0.
- From then on phase(m) = phase(m - 1) + F(m - 1) modulo 2^32, where F(k) is
  ``nco_freq[c]`` of the frame that sample k belongs to. A frequency change
  at a frame marker therefore keeps the phase continuous: the first sample of
  the new frame still carries the phase reached with the old increment.
- Sine and cosine come from a quarter-wave table of 257 entries (u1.16)
  with a first-order Taylor correction, rounded to s1.16. By construction the
  complex error against e^(j 2 pi phase / 2^32) stays below 1.9 LSB of 2^-16
  (table rounding, Taylor remainder and output rounding), 90.7 dB below full
  scale. Measured over 96,000 phases the worst error is 1.43 LSB (93.3 dB
  below, 1.50 LSB in the worst of all runs) and the rms error 0.59 LSB
  (101.0 dB below). No spur can exceed the rms error, so the spurious-free
  range is at least 100 dBc, and at least 90 dBc even if all the error fell
  into one spur.

Gain, gating and sum
~~~~~~~~~~~~~~~~~~~~

The antenna sample is::

  y = sat16(round(sum over c of gate_c * (g_(2a+c) / 32768) * x_c * e^(j 2 pi phase_c / 2^32)))

with x_c the s2.13 input of carrier c, g the u1.15 gain of stream 2a + c and
gate_c the carrier's gate bit. A carrier outside its gate contributes exact
zero. The rotated sample is truncated at 2^-17 and the final sum is rounded
half up (toward +infinity) to s2.13 and saturated to 16 bits. The output
differs from the real-arithmetic formula by at most
0.6 + 4 x 10^-5 x sum of g_c abs(x_c) / 32768 LSB outside saturation.
``o_evt.sat_mix`` is set for each output sample whose I or Q saturated, in
the cycle it leaves the sum.

Antenna delay
~~~~~~~~~~~~~

Every sample of a frame leaves with the delay of its own frame. A delay
change takes effect at the antenna's frame marker at the mixer input:

- A delay grown by k sends k samples of zero with gate 0 and no marker
  between the last sample of the old frame and sample 0 of the new frame.
- A delay shrunk by k drops the last k samples of the old frame.
- No sample is sent twice. Sample 0 of the new frame always leaves at
  4(m + d_new) as above.
- After a lock the first d output samples of the antenna are zeros with
  gate 0.
- Two frame markers of one antenna must be at least 64 samples apart (a real
  frame is 1,228,800 samples).

Frame bank fields
~~~~~~~~~~~~~~~~~

Each field is taken at the unit's frame marker, per antenna where the field
is per antenna. Before the first marker after reset the unit uses ``i_cfg``
as it is.

=================  ==================================================
Field              Taken at
=================  ==================================================
``nco_freq[c]``    antenna 0's marker at the input, for both carriers
``gain[2a+c]``     antenna a's marker
``ant_delay[a]``   antenna a's marker
=================  ==================================================
