DAC ports and meters
--------------------

``tba_dac`` collects the four antenna samples of one 122.88 Msps sample and
presents them together, and keeps a power meter, a peak hold and a clip
counter per antenna.

Ports
~~~~~

- ``o_dac_iq[a]`` = {Q, I}, I in [15:0], s2.13. It is exact zero while the
  antenna's sample has gate 0 (no carrier gate open).
- ``o_dac_valid`` is high for one cycle in every fourth cycle. Sample m of
  antenna a with delay d_a is on the port at out_time 4(m + d_a) + L_OUT,
  with L_OUT = 3 + DUC_LAT + MIX_LAT + CFR_LAT + DAC_LAT and DAC_LAT = 2.
  The word leaves two cycles after antenna 3 of the sample reaches the unit.
- A port word is sent only when antennas 0 to 3 of one sample arrived in four
  consecutive cycles. While the stream is unlocked or drained ``o_dac_valid``
  stays low, so a relock leaves a gap of at least four cycles and the cadence
  restarts in the phase of the new stream.

Meters
~~~~~~

The meters take each antenna's sample as it enters ``tba_dac`` (zero while
the gate is closed). A sample of antenna a is in the meter outputs a cycles
after its port cycle, so antenna 0 shows in the same cycle and antenna 3
three cycles later. The antennas of a sample that has no port word, at the
start of the cadence after a lock or left by a relock drain, are metered
although they never reach the port.

==========  ======  =================================================================
Field       Bits    Meaning
==========  ======  =================================================================
``power``   48      sum of I^2 + Q^2 over the last complete window of 2^k samples
``peak``    32      largest I^2 + Q^2 since the last clear
``clip``    32      samples with abs(I) >= clip_level or abs(Q) >= clip_level since
                    the last clear, holding at 2^32 - 1
==========  ======  =================================================================

- k is ``meter_log2``; values above 16 act as 16, so the 48-bit sum can never
  wrap (2^16 x 2^31).
- A window starts at the antenna's frame marker and, before the first
  marker, at the first sample after reset. When the window's 2^k-th sample
  arrives ``power`` is replaced. A window left unfinished by a frame marker
  is dropped. ``power`` reads zero until the first window ends.
- A relock does not restart the power window. The window in progress goes on
  with the new stream's samples until its first frame marker.
- ``clip_level`` is unsigned. A level of zero counts every sample.
- ``i_meter_clr_peak[a]`` and ``i_meter_clr_clip[a]`` restart the peak and the
  clip count. A clear whose update cycle is u counts in the new period the
  samples that reach the meter outputs from cycle u + 1 on.
- ``meter_log2`` and ``clip_level`` are taken at each antenna's frame marker
  at the unit input. Before the first marker after reset ``i_cfg`` is used as
  it is.
- Formatting cannot saturate, because the port carries the 16-bit samples
  unchanged. ``o_evt.sat_dac`` therefore marks each clipped sample (the
  samples the clip counter counts, also while it holds at its maximum).
