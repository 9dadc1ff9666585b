PRACH extraction (tba_prach_occ, tba_prach)
-------------------------------------------

Two units extract the random-access preambles. ``tba_prach_occ`` follows ADC
time and issues one record per carrier and occasion at the occasion's first
sample, with a copy of every PRACH setting the occasion uses. ``tba_prach``
takes the eight 30.72 Msps streams of the down-converter, mixes the four
streams of a carrier with the occasion's own NCO, decimates them to 1.28 Msps
(formats 0 to 3) or 7.68 Msps (format 4), writes the 1,024 samples of each
repetition into four pool pages and issues one job per stream and
repetition.

Formats, lengths and subframe types follow 3GPP TS 36.211. A record's
settings stay in force for its occasion until the last repetition ends,
whatever commits happen meanwhile, and ``tba_prach`` reads nothing from the
frame bank.

Occasions
~~~~~~~~~

============  ===========  ==========  =============  ============  ==================================
Format        CP (Ts)      Sequence    Capture rate   Repetitions   First CP sample
============  ===========  ==========  =============  ============  ==================================
0             3,168        24,576 Ts   1.28 Msps      1             start of a U subframe
1             21,024       24,576 Ts   1.28 Msps      1             start of a U subframe
2             6,240        24,576 Ts   1.28 Msps      2             start of a U subframe
3             21,024       24,576 Ts   1.28 Msps      2             start of a U subframe
4             448          4,096 Ts    7.68 Msps      1             4,832 Ts before the end of an S
                                                                    subframe with UPPTS = 2
============  ===========  ==========  =============  ============  ==================================

Carrier c has an occasion in subframe sf of a frame with SFN n when, in the
frame bank in force for that frame:

- its PRACH enable is set, its format is 0 to 4, ``car_en[c]`` is set and its
  RB count is 6 to 100,
- bit sf of its PRACH subframe mask is set, and n is even or the even-only
  bit is clear,
- subframe sf is of type U (pattern value 2, or 3, which counts as U) for
  formats 0 to 3, or of type S with ``uppts_sym`` of 2 for format 4 (a value
  of 3 counts as 2, as for the uplink symbols).

FDD (ten U subframes) therefore has no format 4 occasion. The unit does not
check that a long format fits its subframes: an occasion that runs into a D
subframe is still issued.

The sequence of an occasion starts ``seq_start`` Ts into the frame in which
the occasion starts: ``30,720 sf + CP`` for formats 0 to 3 and
``30,720 sf + 26,336`` for format 4. The repetitions of formats 2 and 3 follow
each other without a gap. Every sequence start is a multiple of 24 Ts
(formats 0 to 3) or 4 Ts (format 4) from the frame start, so every capture
sample is a fixed sample of the 1.28 or 7.68 Msps grid of the frame.

Occasion records (tba_prach_occ)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  ====  ===========  ============================================================
Port               Dir   Type         Meaning
=================  ====  ===========  ============================================================
``i_clk``          in    1            491.52 MHz clock
``i_rst_n``        in    1            synchronous reset, active low
``i_tick``         in    adc_tick_t   ADC slot ticks of the timer
``i_cfg``          in    rx_cfg_t     frame bank (``prach``, ``car_en``, ``n_rb``,
                                      ``tdd_pattern``, ``uppts_sym``)
``i_sfn``          in    10           SFN of the current frame, new from the tick with ``sof``
``i_flush``        in    1            level, no record while high
``o_occ_valid``    out   1            a record in this cycle, registered
``o_occ``          out   prach_rec_t  car, sfn, subframe, a full copy of the carrier's
                                      ``prach_cfg_t``, seq_start
``o_busy``         out   1            a record is on its way to the output
=================  ====  ===========  ============================================================

The unit counts the slot ticks from each tick with ``sof`` into a subframe
and a position in it, and tests both carriers when the position is 0 (formats
0 to 3) or 103,552 ADC samples (format 4). The bank and ``i_sfn`` are read in
the cycle after that tick. A commit lands four slots before a frame start and
no occasion starts there, so this is the bank of the frame. Carrier 0's record
is on ``o_occ`` two cycles after the cycle of the tick and carrier 1's three
cycles after it, so the two carriers of one occasion leave in consecutive
cycles, carrier 0 first. The record therefore arrives at ``tba_prach`` about
150 cycles before the stream sample it names (the ADC port and DDC latency).

The count stops at a tick without ``aligned``, at a tick while ``i_flush`` is
high and at a missing frame start, and resumes at the next tick with ``sof``.
No record leaves while ``i_flush`` is high, and a flush drops a record still
on its way. ``i_rst_n`` clears the count, and a tick with ``sof`` in the first
cycle after the reset is counted.

Capture unit ports (tba_prach)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ====  ===========  =========================================================
Port                  Dir   Type         Meaning
====================  ====  ===========  =========================================================
``i_clk``             in    1            491.52 MHz clock
``i_rst_n``           in    1            synchronous reset, active low
``i_flush``           in    1            level: stop every capture, return every page
``i_lock``            in    1            one-cycle strobe of the time base at a lock
``i_prach_room``      in    5            free entries of the PRACH job queue
``i_beat``            in    rx_beat_t    the DDC output, one stream sample every second cycle
``i_occ_valid``       in    1            an occasion record in this cycle
``i_occ``             in    prach_rec_t  the record
``o_take``            out   1            the page on ``i_page`` is taken
``i_page_ready``      in    1            ``i_page`` may be taken in this cycle
``i_page``            in    7            the free page offered
``o_ret_valid``       out   1            ``o_ret_page`` is given back, held until taken
``o_ret_page``        out   7            the page given back
``i_ret_ready``       in    1            the return is taken in this cycle
``o_pool_we``         out   1            pool write, held until ``i_pool_wready``
``o_pool_page``       out   7            page of the write
``o_pool_addr``       out   8            word in the page
``o_pool_wdata``      out   cplx16_t     the capture sample
``i_pool_wready``     in    1            the write is taken in this cycle
``o_job_valid``       out   1            a job in this cycle, always accepted
``o_job``             out   rx_job_t     the job of one stream and repetition
``o_busy``            out   1            an occasion, a page, a write or a job is still in the unit
``o_evt``             out   rx_evt_t     ``sat_prach``, ``prach_skip`` and ``overrun``
====================  ====  ===========  =========================================================

Every output comes from a register, except ``o_take``, which answers
``i_page_ready`` in the same cycle. The valid outputs are also held low while
``i_rst_n`` is low. The beats must keep the DDC cadence: at most one every
second cycle, streams in the order 0 to 7, one sample per stream every 16
cycles, and all eight streams of one stream sample within one 16-cycle round.
A record must reach ``i_occ`` at least one cycle before the beat of its first
CP sample reaches ``i_beat`` on any of its streams.

Running occasions
~~~~~~~~~~~~~~~~~

A carrier holds one occasion at a time. The occasion runs from its record
until each of the carrier's four streams has issued the job of its last
repetition. A record that arrives while its carrier's occasion runs is
skipped: no capture, no job, and one ``prach_skip`` event. A record that
arrives during a flush is ignored.

Each stream of the occasion starts at its beat whose frame Ts index (counted
from the latest ``sof`` beat of the stream) equals ``seq_start - CP``, and
from there counts its own samples, so a capture that runs across a frame
start is not disturbed by it. The last job of a stream leaves within 3,600
cycles (225 Ts) after the beat of the stream's last sequence sample (270
cycles for format 4). An occasion whose first CP sample comes at least 240 Ts
after the end of the previous occasion's last sequence is therefore always
taken, and one that starts before that end is always skipped. Occasions that
do not overlap leave at least 288 Ts between them (format 4 at the end of
subframe 9, then a format set by a commit at the next frame start), and 2,976
Ts within one format, so only overlapping occasions are skipped, for example
format 1 in two consecutive subframes.

PRACH NCO and decimation
~~~~~~~~~~~~~~~~~~~~~~~~

For stream sample n of an occasion, counted from its first CP sample (n = 0),
the unit mixes each of the carrier's four streams

  y[n] = x[n] exp(-j 2 pi psi[n] / 2^32), psi[n] = n F modulo 2^32

where F is the record's ``nco_freq``. Software sets F so that preamble
subcarrier 0 lands at bin -419 (format 4: -69), that is the preamble's
centre at 0 Hz. The NCO is a ``tba_mix_nco``, shared by the eight streams.

Two maximally flat half-bands (hb) decimate by four, 30.72 to 15.36 to
7.68 Msps, with outputs on the samples whose Ts index in the frame is even and
then a multiple of four. Both are instances of ``tba_ddc_hb`` on the downlink
half-band kernel, each time-shared by the eight streams. Format 4 captures
the second half-band's output. Formats 0 to 3 pass it through a symmetric
decimator by six (h6) that computes its outputs only on the capture samples,
which lie on Ts indices that are multiples of 24.

The half-length of the chain is 5 + 2 x 5 + 4 x 49 = 211 Ts for formats 0 to
3 and 15 Ts for format 4. Both are shorter than the shortest CP (448 Ts), so
every capture sample depends only on stream samples of its own occasion, from
the first CP sample on. No earlier sample matters, and the phase of the NCO
before the occasion is not defined.

Filters
~~~~~~~

Both lists are integers over 2^18 that add up to exactly 2^18, so each stage
has a gain of exactly 1.0 at DC. The half-band's odd taps are the Lagrange
weights for half-sample interpolation, exact in 18 bits. h6 has 99 taps,
h6[-49] to h6[49], designed equiripple over the passband and every band that
folds into it at 1.28 Msps, scaled to a DC gain of one and rounded with the
sum held at 2^18 (``scripts/design_prach_filters.py`` prints both lists and
every figure below).

======  ====  =====================================================================
Filter  Taps  Integer list over 2^18
======  ====  =====================================================================
hb      11    1536, 0, -12800, 0, 76800, 131072, 76800, 0, -12800, 0, 1536
h6      99    42932, 41039, 35848, 27739, 18255, 9027, 943, -4916, -8296, -8710,
              -7014, -4194, -877, 2015, 4125, 4627, 3963, 2584, 775, -921, -2351,
              -2736, -2444, -1691, -649, 379, 1363, 1634, 1513, 1100, 509, -92,
              -764, -933, -904, -677, -376, -38, 389, 498, 493, 393, 240, 90, -197,
              -237, -287, -228, -224, -179
======  ====  =====================================================================

The h6 row lists the centre tap h6[0] and then h6[1] to h6[49], and the
other side is their mirror image. The sums of the absolute taps are 1.1953 (hb) and
1.7619 (h6).

The passbands are the preamble's bins: 839 x 1.25 kHz (+-525 kHz) for formats
0 to 3 and 139 x 7.5 kHz (+-521 kHz) for format 4. The folding bands are
every stream frequency that lands in the passband at the capture rate.

=================================  ================  ===================  =================
Stage or chain                     Passband ripple   Folding band         Attenuation
                                   (peak to peak)
=================================  ================  ===================  =================
hb at 30.72 Msps                   below 0.0001 dB   14.835 to 15.36 MHz  132.6 dB
hb at 15.36 Msps                   below 0.001 dB    7.155 to 7.68 MHz    96.6 dB
h6 at 7.68 Msps                    0.0823 dB         k x 1.28 MHz +-525   64.3 dB
                                                     kHz, k = 1 to 3
chain, formats 0 to 3              0.0824 dB         f + k x 1.28 MHz     64.3 dB
chain, format 4                    0.0001 dB         f + k x 7.68 MHz     101.4 dB
=================================  ================  ===================  =================

The required figures are a ripple of at most 0.1 dB and an attenuation of at
least 60 dB.

The decimator by six keeps a history of each stream's 7.68 Msps samples in
blocks of three, centred on the samples whose index is a multiple of three,
so an output reads 33 blocks, and blocks b - j and b + j meet in one pre-add.
One engine, shared by the streams, reads a block per cycle and computes an
output in 34 cycles on three multipliers. The eight streams ask for at most
eight outputs every 384 cycles, so the engine is busy at most 272 of them. A
request waits for at most the seven other streams, and the history holds 35
blocks per stream, two more than an output reads.

Capture, pages and jobs
~~~~~~~~~~~~~~~~~~~~~~~

Capture sample m (0 to 1,023) of repetition r is the decimated value at
stream sample

  n = CP + 24,576 r + 24 m (formats 0 to 3), n = 448 + 4 m (format 4)

of the occasion. It goes to page m / 256 of the repetition, word m modulo 256.
A stream asks for each page eight capture samples before the page's first
sample (the first page of an occasion eight 7.68 Msps samples before its
first capture or decimator request), and the unit takes one page at a time
with ``o_take`` when ``i_page_ready`` is high, round robin over the streams
that ask.

If the page is not there when its first sample is written, the stream's
capture of that repetition is dropped: the pages it holds are given back
through ``o_ret_*``, its later samples of the repetition are not written, one
``overrun`` event is counted, and at the end of the repetition a job with
``lost`` = 1 and no pages still leaves. The next repetition (formats 2 and 3)
starts afresh. Each stream and admitted repetition of a taken occasion thus
gives exactly one job, in the order of the repetitions.

A repetition is admitted for all four streams of its carrier at once, when
its first page is asked for, only if ``i_prach_room`` less the entries already
promised to admitted repetitions that have not pushed their jobs leaves room
for four jobs. A repetition that is not admitted takes no page, writes
nothing and gives no job on any of the four streams, so no PRACH slot is
written for it, and it counts one ``overrun`` per stream. The occasion goes on
and ends as usual. The queue therefore never overflows, however long the
write channel stalls. The queue holds 16 jobs, which admits both repetitions
of formats 2 and 3 on both carriers while the FFT is busy with symbol jobs.

A job leaves in the cycle after the write of its last sample is taken, with

==============  ==========================================================
Field           Value
==============  ==========================================================
prach           1
lost            1 if the repetition was dropped, then ``pages`` is 0
sat             0 (the FFT and the packer set it)
stream          the stream
sfn, subframe   the record's SFN and subframe (the frame of the occasion's start)
symbol          the repetition, 0 or 1
n_rb            the record's format in [2:0]
comp            0
fft_shift       the record's ``fft_shift``
cp_ext,         0
last_of_sf
pages[0..3]     the pages of samples 0-255, 256-511, 512-767 and 768-1,023
pages[4..7]     0
==============  ==========================================================

Pool writes
~~~~~~~~~~~

Writes leave through a two-entry queue and an output register, and a write
on ``o_pool_*`` waits, unchanged, until ``i_pool_wready`` is high. A write
that finds the queue empty and the output register free or being taken goes
straight to the output register. The window
unit has priority on the port and writes in at most one cycle of two. Format
4 samples arrive at most one every second cycle (all eight streams give at
most 8 x 7.68 Msps) and decimator outputs at most one every 34 cycles (at
most 8 x 1.28 Msps). The two never meet: in each 64-cycle round of h2 outputs
the format 4 samples take the first 16 cycles, and the decimator outputs leave
47 + 34k cycles (modulo 64) after the h2 output of the round's first request,
which is one of the first two. With the port free in at least one cycle of two, a new sample never
finds more than one write waiting in the queue. Assertions check both.

Flush, lock and reset
~~~~~~~~~~~~~~~~~~~~~

``i_flush`` is a level. From the cycle after it rises the unit takes no
record, ends every occasion, drops the queued writes and gives back every
page it holds (spare pages, pages of repetitions in progress and of
repetitions whose job has not left) through ``o_ret_*``, one per cycle as
``i_ret_ready`` allows. A write or a job may still appear in the cycle after
``i_flush`` rises, and none from the second cycle on. ``o_busy`` stays high
until every page is back and the pipelines are empty.

``i_lock`` clears the half-band histories, the samples in the mixer, every
stream's NCO phase and the frame index count (the next ``sof`` beat restarts
it), and drops the decimator's pending outputs. It is only given while no
occasion runs (after a reset or a flush), which an assertion checks.

``i_rst_n`` clears the same state and every occasion, page and job, and the
unit takes a record or a beat in the first cycle after the reset. The page
allocator is reset with the unit, so no page is given back.

Reference model
~~~~~~~~~~~~~~~

With hb and h6 the integer lists divided by 2^18, and for each stream of a
taken occasion, from its first CP sample on:

- y[n] as above, with y[n] = 0 for n < 0,
- u[i] = sum over k of hb[k] y[2i - k], v[l] = sum over k of hb[k] u[2l - k],
  w[p] = sum over k of h6[k] v[6p - k], each centred (k from -5 to 5, or -49
  to 49), so v[l] is the value at n = 4l and w[p] at n = 24p,
- the capture sample is v at n (format 4) or w at n (formats 0 to 3), rounded
  to the nearest integer (halves up) and saturated to -32768 to 32767, I and
  Q apart, in units of the s2.13 LSB.

===================  =========================  =====================================
Point                Format                     Rounding
===================  =========================  =====================================
NCO                  s1.16                      ``tba_mix_nco``, error below 1.9 x 2^-16
mixed sample y       22 bits, 5 below the LSB   truncated (toward minus infinity)
hb output u          22 bits, 5 below the LSB   half up
hb output v          23 bits, 5 below the LSB   half up
h6 input             20 bits, 2 below the LSB   half up
capture sample       s2.13                      half up, then saturated
===================  =========================  =====================================

Nothing before the capture sample overflows: the mixed sample is at most
1.0001 sqrt(2) full scale and the half-band gains are at most 1.1953 each.
``o_evt.sat_prach`` is high once for each capture sample whose I or Q
saturated, dropped repetitions included.

Against the model in double precision every captured I and Q differs by at
most

  0.5 + 0.0790 + 2.9 x 10^-5 A (format 4)

  0.5 + 0.3594 + 2.9 x 10^-5 A (formats 0 to 3)

LSB, saturated samples included (compared with the saturated model value).
0.0790 = 2^-6 + 1.1953 (2^-6 + 1.1953 x 2^-5) is the rounding carried to v,
and 0.3594 = 1.7619 (2^-3 + 0.0790) adds the rounding of the h6 input. A is
the chain applied to abs(x) with the absolute values of the taps, and
2.9 x 10^-5 = 1.9 x 2^-16 is the NCO error. The model needs the stream samples
from the first CP sample to 211 samples after the last capture sample.

Storage
~~~~~~~

The decimator history is 8 streams x 35 blocks x 3 samples x 40 bits =
33,600 bits, held in 24 register files of 35 words (one per stream and block
position). The half-band histories hold 2 x 8 x 5 x 89 = 7,120 bits. With the
pipelines, the per-stream counters and the page slots, synthesis counts
about 47,000 registers in ``tba_prach``.
