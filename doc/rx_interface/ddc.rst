Down-converter (tba_ddc)
------------------------

``tba_ddc`` turns the four 122.88 Msps antenna streams into the eight
30.72 Msps streams s = 2a + c. Each antenna sample is mixed down by both
carrier NCOs, which gives two mixed samples per cycle. Two half-band
decimators follow, h1 from 122.88 to 61.44 Msps (one sample per cycle) and
h2 from 61.44 to 30.72 Msps (one sample every two cycles), and a per-stream
gain ends the chain. Both decimators are instances of the downlink
half-band kernel ``tba_duc_hb``, shared by the eight streams, and the NCOs
are instances of ``tba_mix_nco``.

Ports
~~~~~

=============  ====  ===========  =====================================================
Port           Dir   Type         Meaning
=============  ====  ===========  =====================================================
``i_clk``      in    1            491.52 MHz clock
``i_rst_n``    in    1            synchronous reset, active low
``i_lock``     in    1            one-cycle strobe of the time base at a lock
``i_cfg``      in    rx_cfg_t     committed frame bank (``nco_freq``, ``gain``)
``i_beat``     in    adc_beat_t   one ADC sample of all four antennas every fourth cycle
``o_beat``     out   rx_beat_t    one stream sample every second cycle, registered
``o_evt``      out   rx_evt_t     ``sat_ddc`` only
=============  ====  ===========  =====================================================

Datapath
~~~~~~~~

- Mix. The unit mixes the ADC samples in pairs, an odd sample n - 1 and the
  even sample n after it. In the eight cycles after the pair it takes one
  stream per cycle, so two complex multiplies per cycle cover all eight
  streams. Two NCOs, one for the odd and one for the even sample of the
  pair, take the phase of the step's carrier in turn. The phase of sample n
  is known at the odd beat before it, because a frame marker only changes
  the increment after its own sample.
- h1. The kernel ``tba_duc_hb`` (PAIRS = 3, one step per cycle) takes the
  odd sample as its history sample and carries the even one, with ``sof``
  and ``aligned``, as side bits. When the newest odd sample is 2m + 5, the
  pairs are centred on sample 2m, whose even sample sits at the kernel's
  centre tap. The centre term (2^17 times the even sample) is added after
  the kernel's sum.
- h2. Each stream's two h1 outputs of a 4-sample group wait in hold
  registers, and h2 (PAIRS = 6, one step every second cycle) reads them in
  stream order in the same way.
- Gain. One multiply per output sample, then rounding and saturation.

Filters
~~~~~~~

Both filters are symmetric half-bands whose taps are integers over 2^18.
Every second tap is zero, the centre tap is 2^17, and the taps add up to
exactly 2^18, so the gain at DC is exactly 1.0.

======  ====  =====================================================================
Filter  Taps  Integer list over 2^18
======  ====  =====================================================================
h1      11    2005, 0, -14070, 0, 77601, 131072, 77601, 0, -14070, 0, 2005
h2      23    -178, 0, 1001, 0, -3384, 0, 9017, 0, -22407, 0, 81487, 131072,
              81487, 0, -22407, 0, 9017, 0, -3384, 0, 1001, 0, -178
======  ====  =====================================================================

The decimators use the designs of the downlink interpolators
(``scripts/design_halfband.py``). The interpolators' own lists would meet
the ripple and alias figures as decimators (85.0 dB for HB2 as h1, 84.8 dB
for HB1 as h2), but their odd taps were rounded one by one and their gain at
DC is 1 +- 4.6 x 10^-5. The decimator sets are therefore rounded with the
sum held at 2^16 per side, each pair moving at most 3 from its rounded
value, and of those sets the one with the most attenuation is kept.
``design_halfband.py --ddc`` prints them.

=============================  ========================  ========================
Figure                         h1 (at 122.88 Msps)       h2 (at 61.44 Msps)
=============================  ========================  ========================
passband                       0 to 9 MHz                0 to 9 MHz
passband ripple                0.00117 dB peak-peak      0.00102 dB peak-peak
band that folds into +-9 MHz   52.44 to 61.44 MHz        21.72 to 30.72 MHz
attenuation of that band       81.41 dB                  84.50 dB
gain at DC                     exactly 1                 exactly 1
=============================  ========================  ========================

For the whole chain the ripple over -9 to +9 MHz is 0.00188 dB peak-peak,
and every ADC frequency that lands in -9 to +9 MHz of the 30.72 Msps output
(f + 30.72 k MHz, k = 1, 2, 3) is at least 81.41 dB down.

Reference model
~~~~~~~~~~~~~~~

With h1 and h2 the integer lists divided by 2^18, the unit computes for
stream s = 2a + c

- y[n] = x_a[n] exp(-j 2 pi phi_c[n] / 2^32), with the phase of the DDC
  rules in the interface,
- v = ``resample_poly(resample_poly(y, 1, 2, window=h1), 1, 2, window=h2)``
  on a run of y that starts at an ADC index n0 divisible by four (counted
  from the frame start), so v[i] is the centred filter output at ADC sample
  n0 + 4i. resample_poly with up = 1 uses the window as it is and removes
  the filter delay, so every tap list is applied centred,
- z[j] = g_s v[j] / 32768, with g_s the stream's gain (u1.15),
- the output is z rounded to the nearest integer (halves up) and saturated
  to -32768 to 32767, in units of the s2.13 LSB, I and Q separately.

The run must start at least 27 ADC samples before the first output that is
compared (the half-length of the chain) so that resample_poly's zero padding
does not reach it.

Output order and latency
~~~~~~~~~~~~~~~~~~~~~~~~

The unit runs a 16-cycle schedule set by the ADC beats. Let T count cycles
modulo 16, with T = 0 in the cycles in which ``i_beat`` carries a sample
with ``idx[1:0]`` = 0. Stream s leaves in the cycles T = 2 + 2s, so the
streams follow in the order 0 to 7, one beat every second cycle, and
``o_beat`` is idle in the other cycles.

Stream sample j (the filtered value at ADC sample 4j) of stream s leaves
``DDC_LAT + 2s`` cycles after the cycle in which ``i_beat`` carried ADC
sample 4j, with DDC_LAT = 146. ``sof`` and ``aligned`` of the output beat
are those of the ADC beat of sample 4j, so ``sof`` marks stream sample 0 of
every frame.

The 4:1 decimation phase is taken from ``idx[1:0]`` of every beat: h1
outputs sit on the samples with ``idx[0]`` = 0 and h2 outputs on those with
``idx[1:0]`` = 0. The time base must therefore count ``idx`` from the lock
on, the beats before the first frame start included, so that ``idx[1:0]``
is n modulo 4 for ADC sample n. The first stream sample of a frame depends
on ADC samples from 27 before the frame start.

Frame bank and lock
~~~~~~~~~~~~~~~~~~~

==================  =======================================================================
Field               Taken
==================  =======================================================================
``nco_freq[c]``     in the cycle of an ADC beat with ``sof``, for the sample of that beat
                    onwards (the phase of that sample still uses the old word)
``gain[s]``         4 cycles before stream sample 0 of a frame of stream s leaves, for that
                    sample onwards
==================  =======================================================================

The frame bank must hold the new frame's settings by the cycle of the ADC
beat with ``sof``. Before the first frame marker after a reset or a lock the
unit uses ``i_cfg.gain`` as it stands 4 cycles before each sample leaves.

``i_lock`` clears both NCO phases, the filter histories and the samples in
flight. The NCO phase then stays zero up to and including the first ADC
sample with ``sof`` (S0), and from there advances by the committed word of
each sample's frame. A beat presented in the cycle of ``i_lock`` counts as
before the lock. With o the first ADC sample after the lock with an odd
``idx``, the outputs after the lock are exactly those of the reference model
run on ADC samples that are zero before o. Output beats resume with the
first stream sample at or after ADC sample o - 29 and then follow without a
gap. ``i_rst_n`` clears that state and the latched settings as well, so the
same holds after a reset, and a beat in the first cycle after the reset is
taken.
Before the first lock after reset the NCO phase is zero and the output beats
carry ``aligned`` low.

The ADC port delivers a beat in every sample slot once locked. If beats stop
while the block is unlocked, the output stops after the last stream sample
whose ADC samples up to 28 later have arrived.

Precision
~~~~~~~~~

==============  ========  ============================================================
Point           Format    Rounding
==============  ========  ============================================================
NCO             s1.16     ``tba_mix_nco``, complex error below 1.9 x 2^-16
mixed sample y  s3.18     truncated (toward minus infinity)
h1 output u     s3.18     half up
h2 output v     s4.18     half up
stream sample   s2.13     g v / 32768 rounded half up, then saturated to 16 bits
==============  ========  ============================================================

No stage before the gain can overflow, because the mixed sample is at most
1.0001 sqrt(2) full scale and the filters' absolute tap sums are 1.2147 (h1)
and 1.3963 (h2). Saturation therefore happens only at the stream sample.
``o_evt.sat_ddc`` is high in the cycle of each output beat whose I or Q
saturated.

Against the reference model in double precision, every output I and Q
differs by at most

  0.5 + (g_s / 32768) (0.0905 + 2.9 x 10^-5 A_j)

LSB, saturated samples included (compared with the saturated model value).
The term 0.0905 is the internal rounding carried through the filters
(2^-6 + 1.3963 (2^-6 + 1.2147 x 2^-5)). The term 2.9 x 10^-5 = 1.9 x 2^-16
is the NCO error, and A_j is the chain applied to abs(x_a) with the absolute
values of the taps, that is
``resample_poly(resample_poly(abs(x), 1, 2, window=abs(h1)), 1, 2, window=abs(h2))[j]``.
At full scale (A_j up to 78,600) the NCO term reaches 2.3 LSB at unit gain,
and with abs(x) below 1,000 LSB it stays under 0.64 LSB at unit gain.
