Receive block verification
==========================

The receive block is checked by unit testbenches of its harder units and by
one top-level testbench, all self-checking, in both simulators, with
assertions on and, in Verilator, from a random initial state. Expected values
come from the specification, through models written apart from the RTL.

Top-level testbench
-------------------

A run of ``tb_rx_top`` has three steps, which the test runner starts from the
run list:

1. ``dv/rxmodel/rx_stim.py`` (the pre-run step) draws the settings from the
   seed and the run's keys, and writes the register writes, the ADC samples
   and the timing facts into the run folder. The uplink signal of each
   carrier and antenna is random QPSK, 16QAM or 64QAM on every subcarrier
   with the half-subcarrier shift and the CP of each subframe, built at
   30.72 Msps, resampled to 122.88 Msps with a long filter of its own,
   shifted to the carrier's offset, summed and quantized to 16 bits at about
   -10 dBFS (complex rms 10 dB below 32,768 LSB). PRACH runs add Zadoff-Chu
   preambles at a known delay.
2. The testbench plays the case. Plain classes with mailboxes and tasks
   drive the AXI4-Lite writes, the frame pulses (with stray and missing
   ones on request), the ADC ports (with withheld and extra valids), and a
   DDR write slave with a random latency of up to 983 cycles (2 us), random
   back-pressure on AW and W, SLVERR injection on a data or header burst,
   and a queue that is dropped on reset. A software model polls PROD or
   waits for the interrupt, reads each published slot from the slave's
   memory, dumps it and advances CONS at the rate the test sets. A
   transaction-level model predicts from the register writes, pulses and
   resets every slot: ring, index, address, the sixteen header words,
   sequence number, statuses, block sizes, and every drop with its reason.
   The scoreboard compares the dumped slots and the write trace with it and
   checks the counters, interrupt bits, producer indices and sequence
   numbers at the end.
3. ``dv/rxmodel/check_rx.py`` (the post-run step) runs the double-precision
   model on the ADC samples that were driven (NCO, the listed half-band
   coefficients through ``resample_poly``, gain, window, rotation,
   ``numpy.fft`` with 2^-S, the compression rule, and the PRACH path) and
   checks every bin of every slot against the per-bin bound of the Accuracy
   section, every symbol and repetition at 60 dB or more, compressed RBs
   against their bound and the smallest-exponent rule, and for PRACH the
   preamble's delay found by correlation over the returned bins.

Port assertions in the testbench check the AXI4 rules (stable payloads,
16-byte INCR bursts of at most 64 beats, no 4 KiB crossing, at most eight in
flight, WLAST, W in address order), that no write leaves the header or an
antenna block of the slot being written, that a header goes out only after
every data response of its slot, and that no transfer is taken while reset is
low. A page census checker bound into the block checks that no pool page is
written or read by a stage that does not own it and that no page is freed
twice.

Test plan
---------

===================  ==================================================================
Run                  What it shows
===================  ==================================================================
smoke                both carriers at 100 RBs, uncompressed, a few symbols
full_accuracy        100 RBs on both carriers, normal and extended CP across subframes,
                     QPSK, 16QAM and 64QAM, every symbol at 60 dB or more
comp, comp_one       compressed RBs on both carriers or one
crand_s1 to s4       random settings, RX_ADVANCE at several phases mod 4 and mod 16,
                     ADC valid phases 1, 2, 3 and 0, random bus timing
tdd_uppts1, 2        TDD with one and two UpPTS symbols
cp_change            normal to extended CP under write back-pressure
reconfig_relock      6 to 100 RBs and compressed to uncompressed across a relock, with
                     strides too small: slot-size drops, no write outside a slot
reconfig_ok,         the same change at a real commit at the frame boundary while the
reconfig_small       other carrier runs, with strides that hold (release) and too small
ring_full            a stopped, then slow consumer fills the ring, then recovery
slverr_data          SLVERR on a data burst: bus-error status, slot published
slverr_hdr           SLVERR on a header: nothing published, ring ERROR, restart
overrun,             write stalls that exhaust the pool and back up the job queue:
overrun_long         lost antennas, refused symbols, overrun counter, recovery
relock               relock with windows, jobs and writes in flight, then a new lock
reset_mid            reset with writes outstanding, an access in the first cycle after
                     reset, then a clean run
cadence              withheld and extra ADC valids: zeros in the model, cadence counter
pool_high            aligned carriers with write back-pressure: fewest free pages against
                     the bound of the pool section
pool_worst           the worst case of the pool size derivation: format 2 on both carriers
                     ending just after the last windows of a frame, FFT_ADV rising by 127
                     at the next frame start and a 2 us write stop in every job. The run
                     checks each condition on the block's jobs, then the high-water mark
                     and that nothing is lost
prach0 to prach4,    every PRACH format on both carriers, bins and detection; format 0
prach, prach_load    in every subframe with all eight streams receiving every symbol
prach_x2             formats 1 and 3 in subframe 9 with a commit that changes the PRACH
                     settings at the next frame start
sat_one              a tone saturates the FFT in one symbol of one stream, every other
                     job stays below 0.75 of full scale: saturated bits and FFT counter
sat_neighbours       the same in four symbols of four streams of aligned carriers, so
                     that jobs of both carriers run back to back with the saturating one
sat_prach            the saturating jobs end their symbol times while the repetitions
                     of a format 2 occasion finish, so a PRACH job follows each
sat_early            aligned carriers, no shift before stage 6 and a tone 32 times full
                     scale, so that the job saturates from its first stages on
prach_ring_full      a PRACH ring of two slots that software leaves unread: the second
                     occasion finds it full (no write, counter, interrupt), the third
                     is written after software reads, with the next sequence number
prach_relock,        relock just after the first repetition of format 2 on both
prach_relock_mid     carriers, or in its middle: no slot of the cut occasion, every
                     page back, then a new lock with format 0
prach_skip           formats 2 and 3 with occasions inside the running ones: the skip
                     counter as each record arrives, only the running occasions' slots
prach_tail_before,   a PRACH job becomes ready in the sample before a window's tail,
prach_tail_edge,     in tail sample 0, near the start, in the middle and at the last
prach_tail_first,    sample of the tail (format 4 in UpPTS, format 0 beside an
prach_tail_mid,      extended-CP symbol, format 0 behind the other carrier's symbol
prach_tail_last      jobs): no PRACH job starts in a tail or ahead of a symbol job,
                     and it starts once neither holds it
prach_size           format 4 to 0 across a relock with PRACH strides that fit format
                     4 only: slot-size drop, counter, no write outside a slot
prach_x2_f3          format 3 on carrier 0 and format 1 on carrier 1 in subframe 9 of
                     an even frame across the PRACH settings commit (release)
prach_cfg_off,       one carrier has settings that give no occasion while the other
prach_cfg_mask0,     captures: enable bit clear, empty subframe mask, carrier disabled,
prach_cfg_caroff,    formats 5 to 7, format 4 in FDD or with one UpPTS symbol (formats
prach_cfg_fmt5,      0 to 3 there only in U subframes, pattern value 3 among them). Both
prach_cfg_fmt7,      PRACH rings run, so a slot of that carrier would be seen. NCO words
prach_cfg_f4fdd,     0 and 0xFFFFFFFF on the capturing carrier, and 0x000 PRACH_SHIFT
prach_cfg_f4up1,     with a preamble 20 dB above the data, so that the bins of all
prach_cfg_shift0     eleven unshifted stages peak near 0.9 of full scale
prach_cfg_f4ecp      format 4 in the S subframes of a carrier with extended CP there and
                     of one with normal CP
prach_cfg_even       even frames only on carrier 0 from SFN 1023 to SFN 0, every
                     subframe on carrier 1 (release, a frame and a subframe)
prach_cfg_even_odd   even frames only on carrier 0 from SFN 1022 to SFN 1023, subframe
                     0 of both frames on carrier 1 (release, a frame and a subframe)
ring_stop            ring 0 stopped just after a slot's first data burst: STOPPING until
                     the slot is published, then STOPPED and no write. Placement writes
                     ignored while running, SLOTS stored as 2 and 1,024 at the limits,
                     CLEAR of PROD, CONS and RING_ERR_SLOT with the sequence number
                     kept, and a restart whose first slot is slot 0
meters               clip level and power window committed at the lock, then the peak,
                     clip count and power of every antenna read through the register
                     map and checked against the driven samples
regmap               every word address read from reset against the register tables
                     (reset values, bits outside the fields, SLVERR and 0 for unmapped
                     words), SLVERR and no change for writes to read-only and unmapped
                     words, every field written with all ones and two patterns, byte
                     strobes, the whole-word clamps of ADVANCE, UPPTS and SLOTS, CLEAR
                     and RUN on every ring, and the reset values again after a second
                     reset with every writable register changed. While locked: SFN_INIT
                     and ADVANCE taken only at the lock, IRQ_STATUS cleared bit by bit
                     with o_irq following the enables, a counter kept by a write with
                     bit 0 clear, a clip level, power window and carrier enable written
                     after the commit left out of the frame bank, and ring 0 moved
                     while in ERROR after a header error, its next slot written at the
                     new base
regmap_commit        as regmap, with COMMIT_REQ, STATUS and IRQ_STATUS read through the
                     pins 40 to 32 cycles before the first frame start and again after
                     it, and the clip level answered 17 or more cycles before that
                     frame start, so that the meters of the first frame must use it
fdd_full20           20 frames of FDD at full load: 100 RBs uncompressed with normal CP
                     on both carriers and format 0 in every subframe of both (release)
tdd_uppts_f4         four frames of TDD configuration 0 with two UpPTS symbols and
                     format 4 in both special subframes of both carriers (release)
prach23_both         four frames with format 2 in the even subframes of carrier 0 and
                     format 3 in subframes 0, 3 and 6 of carrier 1, whose occasion in
                     subframe 1 is skipped in every frame (release)
comp_zero            zero on every ADC port: every compressed RB all zero, no status,
                     no saturation count, meters at zero
comp_tone,           one tone per stream in one RB, the rest empty, exponents 0 to 7
comp_tone_s7         across the streams (FFT_SHIFT as drawn, and seven shifts)
comp_ramp            two tones per stream stepping through ten levels from symbol to
                     symbol: every exponent, the packer's saturation and -32,768
comp_clip            one antenna clipped at the ADC for three symbols, the others at
                     -30 dBFS: DDC and FFT saturation counts, saturated bits, meters
comp_clip_adc        the same clipping outside both carriers: the meters see it, and
                     no counter or saturated bit after the ADC
bus_err_sym          DECERR on a data burst of ring 0, SLVERR on a header of ring 1 and
                     DECERR on a later header of ring 0. In ERROR the ring reads RUN 0,
                     RING_ERR_SLOT and PROD at the failed slot, the sequence number
                     unchanged and the bus error interrupt, and writes nothing for one
                     and a half symbol times. Ring 0 is cleared and given a new base
                     there, and each ring's first slot after the restart is checked
bus_err_prach        the same on the PRACH rings: DECERR on the first header of ring 3,
                     which stays in ERROR over the next occasion, then SLVERR and DECERR
                     on data bursts of both rings after the restart
bus_err_irq          header errors on the slot of the last symbol of a subframe and on
                     the first PRACH slot: SF_DONE0 and PRACH stay clear
bus_err_stop         SLVERR on the header of the slot in progress of a STOPPING ring:
                     the ring ends in ERROR, not STOPPED, and restarts at the same PROD
ring_place           ring 0 placed before the lock with bits outside the placement
                     fields and SLOTS written as 1, then filled and wrapped at two
                     slots. Ring 1 started with zero strides drops every slot for size
ring_cons            CONS written as SLOTS: the ring never reads full and PROD wraps
                     over unread slots, each read as it is published
ring_size_slot,      strides that exactly fit 100 uncompressed and 25 compressed RBs,
ring_size_block      beside a slot stride or a block stride 64 bytes short
tdd_win_u12,         special subframe 0 and uplink subframe 1 in two locks joined by a
tdd_win_u21          relock, UPPTS 1 then 2 or 2 then 1, each carrier with normal CP in
                     one lock and extended CP in the other, FFT_ADV 0 and 127
tdd_win_u03          the same with UPPTS 0, then a write of 3 (stored as 2) and pattern
                     code 3 (uplink) in subframe 1
win_sf1              special subframe 1 after a downlink subframe 0, one UpPTS symbol,
                     extended CP at FFT_ADV 127 and normal CP at FFT_ADV 0
win_adv_0_127,       every symbol of a normal and an extended CP subframe on both
win_adv_127_0        carriers, FFT_ADV 0 on one carrier and 127 on the other
win_frame_end        subframes 9 and 0 across a commit that raises FFT_ADV from 0 to
                     127, each carrier with extended CP on one side of the frame start
                     and normal CP on the other (release)
commit_u12,          TDD pattern, UPPTS (1 to 2, 2 to 0) and the CP type of every
commit_u20           subframe of both carriers changed at a commit written in subframe
                     7, with S subframes on both sides of the frame start (release)
===================  ==================================================================

``reconfig_small``, ``prach_x2`` and ``pool_worst`` take a frame or more (5
to 7 million cycles), so the landing list runs the first two in the team's
simulator alone and ``pool_worst`` in Verilator alone, where its cover bin
counts. The runs marked release, ``reconfig_ok``, ``prach_x2_f3``,
``fdd_full20``, ``tdd_uppts_f4``, ``prach23_both``, ``prach_cfg_even``,
``prach_cfg_even_odd``, ``win_frame_end``, ``commit_u12`` and
``commit_u20``, stand in ``tb_rx_top.release``, which ``make rx-release``
and ``make regress`` run.

The window runs take every expected symbol from the frame structure of the
interface specification: the last UPPTS symbols of a special subframe, each
window FFT_ADV samples before the end of its CP. A generator self-test
checks these UpPTS windows against the UpPTS lengths of TS 36.211 table
4.2-1 (2,192 and 4,384 Ts with normal CP, 2,560 and 5,120 Ts with extended
CP). A slot of any other symbol fails a run, as does a missing one, and a
window one sample early or late fails the bin check. The runs also read
UPPTS and TDD_PATTERN back after each write, and a second self-test fails
if the run lists stop covering every UPPTS value under both CP types or
every symbol at FFT_ADV 0 and 127. Every special subframe
configuration of the table has one or two UpPTS symbols, so UPPTS 1 and 2
under both CP types stand for all of them. The additional UpPTS symbols of
later releases cannot be set. The last window of a frame ends on the
frame's last sample at FFT_ADV 0, and ``win_frame_end`` checks it with both
CP types beside the first windows of the next frame at FFT_ADV 127. It takes
a frame, so it stands in the release list.

The ``commit`` runs check that the frame structure follows the bank of each
frame and nothing else. The new TDD pattern, UPPTS and CP masks are written
with the commit request at the start of subframe 7, so the shadow holds them
over the last three subframes of the old frame. Every symbol of frame 0 and
the first subframes of frame 1 is compared with the model. The patterns
differ in every subframe from 7 to 1 and each CP mask is inverted, so a
setting taken one frame early or late, or leaking from the shadow, adds or
removes symbols or flips the CP bit of a header. In ``commit_u12`` subframe
0 of the new frame is uplink, so the first window opens within the frame's
first symbol, and subframe 1 is special with UPPTS 2. In ``commit_u20``
subframe 0, uplink under the old pattern, becomes special with UPPTS 0, so
frame 1 receives nothing until subframe 1. The runs also read STATUS, CTRL,
IRQ_STATUS and the changed shadows before and after the frame start that
serves the request. They take a frame, so they stand in the release list.

The ``prach_cfg`` runs list their occasions by hand from the occasion rule of
the PRACH section for the settings that each run line fixes, and a run fails
if its line gives other settings. Every PRACH job pushed to the scheduler
must name a listed occasion and repetition, and every listed repetition whose
last sequence sample lies more than 10,000 cycles before the check must have
exactly one job on each of its carrier's four streams. The slots are checked
against the model as in the other PRACH runs, and the PRACH registers of both
carriers must read back as written, a format of 5 to 7 included.
``prach_cfg_fmt7`` also sets every bit outside the fields of PRACH_CTRL and
PRACH_SHIFT, which must read 0 and change nothing. The stimulus refuses a
case in which an FFT stage of a PRACH job could come near full scale.

At a PRACH_SHIFT of eleven shifts, and with NCO words near 0x80000000 that
move the capture band into the down-converter's stop band, the bins stay
within their bound but a repetition cannot reach the 60 dB of the accuracy
section, because the rounding of the output or of the capture sample sets the
ratio. No run uses those settings.

The top-level tail runs (``prach_tail_*``) read the job starts at the
scheduler's FFT port
through a monitor bound into ``tba_rxsched``, and take the window and capture
timing from the case and the interface specification. A window's tail holds
from the third cycle after the first beat of sample 1,784 on its earliest
stream to its last beat, and a PRACH job counts as ready from the latest
cycle in which the specification lets its capture unit push it. Each run
fails if a PRACH job starts in a tail or ahead of a queued symbol job, if the
FFT port stays free for more than 8 cycles while a ready PRACH job is held by
neither (the specification gives no latest cycle for that start, so the 8
cycles are the testbench's own bound), or if no tail alone holds a ready job from the sample the run aims
at (below 1, below 8, 88 to 175, or 256 and above). ``prach_tail_before`` fails
unless a PRACH job starts in the sample before a tail.

``prach_tail_edge`` is ``prach_tail_first`` with FFT_ADV 9 instead of 13, so
the last sequence sample of the format 4 occasion comes 4 samples earlier
against the window. The job of stream 0 becomes ready 14 cycles after the
first tail beat (held from tail sample 0.94), and those of streams 2, 4 and
6 follow 4 cycles apart. With a hold of 260 to 263 samples the flag comes
in cycle 19 or later, so the job of stream 0 starts in cycle 16 of the
specified tail and the run fails.

We planted holds in a copy of the RTL and ran the five tail runs with each.
Holds of 0, 1 and 260 to 263 samples ran in both simulators, the others in
the team's simulator alone:

===============  ==================================================
RX_PRACH_HOLD    Tail runs that fail
===============  ==================================================
0, 1             all five (PRACH jobs that never start)
100              all five (PRACH jobs started in a tail)
258, 259         ``prach_tail_edge``, ``prach_tail_first``
260 to 263       ``prach_tail_edge``
264 (specified)  none
265, 270         ``prach_tail_before``
===============  ==================================================

A second monitor, bound into ``tba_rx_top``, times every PRACH job in every
``tb_rx_top`` run. It counts each stream's frame index from its ``sof`` beats
and the occasion from the record the capture unit takes, and notes the beat
of each repetition's last sequence sample at the unit's input. A run fails if
a stream's last job is pushed more than 3,600 cycles after that beat (270
for format 4), or if a PRACH job is offered at the FFT port less than 3
cycles after its push. At the end it prints the spread of both, and of the
offers of jobs that found the output register and the symbol queue empty,
no symbol push and no tail. ``tb_prach`` checks the same push bound at the
unit's ports in every run. Both simulators gave the same figures
(``pool_worst`` runs in Verilator only):

======================  ======  ==============  =========================
Run                     Format  Push (cycles)   Offer, port idle (cycles)
======================  ======  ==============  =========================
``tb_prach``, all runs  0 to 3  3,131 to 3,356  no scheduler
``tb_prach``, all runs  4       269 to 270      no scheduler
``tb_rx_top:prach0``    0       3,132 to 3,356  3 (4 jobs)
``tb_rx_top:prach4``    4       269             none idle
``pool_worst``          2       3,132 to 3,356  none idle
``prach_tail_before``   4       269             3 (2 jobs)
======================  ======  ==============  =========================

Compression edge runs
---------------------

The ``comp_`` edge runs replace the uplink signal after the pre-run step has
drawn the settings, and check each compressed RB against a plan made from the
compression rule as well as against the model. The carriers sit near -30.7
and +30.7 MHz, so that neither carrier's stream folds the other's tones into
its band.

- ``comp_zero`` drives zero on every port. Every rounding of the chain maps
  zero to zero, so every RB must be e = 0 with zero mantissas (the accuracy
  bound alone would accept mantissas of a few LSB). The DDC, FFT and packer
  counters must stay at 0.
- ``comp_tone`` and ``comp_tone_s7`` put one continuous tone on each stream,
  on the first or last subcarrier, on bin 0 or -1, or inside the band. A tone
  at (i - 6N + 1/2) x 15 kHz from the carrier's NCO lands on subcarrier i
  alone in every window. Its level is 0.85 x 255 x 2^e at the best phase, so
  the RB keeps exponent e at every phase of the bin. Every other RB must be
  e = 0.
- ``comp_ramp`` puts two tones on each stream. Their level and phase step in
  the middle of the CP gap before each window, well clear of the DDC's
  response, so that each window holds one level per tone with its main part
  on +I, +Q, -I or -Q. Levels 0 to 7 hold exponents 0 to 7, level 8 is
  32,736 (mantissa 255, saturated) and level 9 is -32,740 (m = -256, not
  saturated). Each RB walks all ten levels in ten symbols. The packer
  counter must lie between the RBs of the required symbols that the model
  puts beyond 32,703.5 by more than B_k and those of all listed symbols
  that it puts within B_k of that limit. The bin notes of the packer pulse
  once per saturated RB, and the interface specification gives no rate.
  The FFT counter must stay at 0, because every stage value stays below the
  last stage's and the bins are at most 32,740 plus B_k.
- ``comp_clip`` adds a tone of 1.5 times full scale to antenna 2 for three
  symbols of carrier 0 and clips it at the ADC, so both parts reach -32,768
  together. The DDC counter must lie between the stream samples whose I or Q
  the model puts beyond the 16-bit range by more than the DDC's own bound
  and those within it. The FFT counter must lie between one and 4,152 per
  saturated job. The packer counter is not checked, because the bins of a
  saturated job are not predicted. The testbench reads the meters at their
  reset settings (CLIP_LEVEL 32,767, a window of 1,024): the power in the
  middle of the clipped stretch, and peak, clip count and power before the
  end, each against the driven samples.
- ``comp_clip_adc`` puts the same clipped tone 0.7 MHz from the centre of
  the ADC band, about 30 MHz from each carrier. The DDC rejects it and its
  harmonics, so the DDC, FFT and packer counters must stay at 0 and every
  saturated bit clear, while the meters show the clipping.

A DDC saturation that leaves the FFT in range cannot be set up: a stream
sample beyond 16 bits puts the FFT's input beyond its range in magnitude.
The rule that a DDC saturation alone leaves the saturated bit clear is
therefore not checked. We planted a clip level of 32,768 and a power window
of 512 in a copy of the testbench's expectation, and ``comp_clip`` failed on
the clip count (26,304 against 13,617) and on the power of every antenna.

``comp_tone`` fails on carrier 0 (100 RBs, FFT_SHIFT 0x352) by up to 1.6
times the bound, in empty RBs. A tone of a few LSB at the stream makes the
stream and rotation roundings periodic, so their error gathers into spurs of
5 to 8 LSB instead of spreading over the bins. Rounding the model's stream
samples half up and the rotated samples half to even, with an exact FFT,
gives the same excess (1.64, 1.17 and 1.66 on antennas 0, 2 and 3), so the
bound of the accuracy notes, which takes the roundings to be independent of
the signal, does not hold for such a tone. ``comp_tone_s7`` runs the same
plan at seven shifts and passes.

The model's self-tests (``test_rx_edges.py``) give a dump of the model's own
bins to the checker and plant one fault at a time: a mantissa of 1 in a zero
run, an exponent one up on a tone RB or on an empty RB, a saturated
mantissa of 254, a mantissa of -255 near -32,768, a missing exponent, and
each counter outside its range. The checker must pass the first and fail
each of the others.

Frame-periodic runs
-------------------

A run of many frames would need a sample file and a model run of every
frame (about 800 MB of samples for 20 frames). ``fdd_full20``,
``tdd_uppts_f4`` and ``prach23_both`` send the same frame instead. The
generator builds one frame of baseband (the same QAM points and the same
preambles at the same delays in every frame), interpolates it as a circle
and rounds the carrier NCO words to multiples of 2^18, whose phase comes
back after the 1,228,800 samples of a frame. The sample file ends with
frame 0, and the testbench repeats its last frame of lines to the end of the
run. The settings do not change during the run.

From frame 1 on every window and every capture sees the same samples, so
the model computes each symbol and repetition of frames 0 and 1 once and
compares each slot of a later frame with its twin in frame 1. Frame 0 is
modelled on its own, since the DDC's history before S0 differs. Each slot
of every frame is checked in full:

- its place in the ring, index, sequence number and header words,
- every bin against the model's bound and the saturated bit, the 60 dB
  floor for uncompressed symbols and for every repetition, and for PRACH
  the preamble found at its sent delay,
- its publication time against the latency margin (40,000 cycles for a
  symbol, 120,000 for a repetition), and that no required slot is missing
  or dropped and no antenna lost,
- the write rules of the port assertions and the page census.

At the end every counter must equal its expected value, and the
interrupt, PROD and sequence registers are read as in every run.
``prach23_both`` expects one skipped occasion per frame. The other counters
must be 0.

What these runs do not cover:

- Data that differs from frame to frame. A fault that only shows when the
  samples or the NCO phase at a frame start change would pass, for example
  an NCO whose phase restarts at each frame start, since the phase of
  these NCO words returns to its start value after every frame.
- NCO words with any of their 18 low bits set, which the other runs draw.
- Settings that change in service, relocks and resets.

Units
-----

====================  ======================================================================
Testbench             Reference and cases
====================  ======================================================================
``tb_rx_regs``        cycle model of the register map: reset values, strobes, shadow and
                      frame bank across commits, ring gating, counters, interrupt, resets
``tb_rx_timer``       independent model of S0, ticks and records: FDD, TDD with UpPTS,
                      all phases of RX_ADVANCE against all valid phases, commits, pulses,
                      relock, reset, ADC cadence and meters
``tb_ddc``            double-precision model of the down-conversion with a per-sample bound
``tb_rxwin``          windows and pages read back through the pool, FFT page returns,
                      PRACH jobs held in window tails, lost windows, refused symbols,
                      flush, reset
``tb_rxfft``          double-precision FFT, exact cases, back-to-back jobs, packed bins
                      and page returns at 6 to 100 RBs and every PRACH format,
                      saturation status of each job next to saturating neighbours
``tb_rxdma``          reference memory image of every slot with a DDR slave model
``tb_prach``,         double-precision PRACH model per format, occasion list from the
``tb_prach_occ``      rules, skipped occasions, exhaustion, refused repetitions
====================  ======================================================================

Coverage
--------

``make coverage`` reports line and branch coverage of the receive block on its
own, from the runs of ``tb_rx_top`` and of the unit testbenches of its own
units. The shared modules (the FFT, the pool, the RAM wrappers, the half-band
and NCO parts) count here through their instances in these testbenches. The
target is 90 % of lines and of branches, as for the downlink block and for
both blocks merged.

The cover bins of the receive block are covergroups of the top-level
testbench, sampled by the scoreboard or at the end of a run:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_rx_symbol``
     - once the slot or drop of an expected symbol is resolved
     - RB count 6, 15, 25, 50, 75, 100, each crossed with compressed or not;
       CP type crossed with compressed or not; UpPTS symbol; result ``slot``,
       ``header_err``, ``ring_full``, ``slot_size``, ``stopped``, ``flush`` (a
       relock or a reset) and ``refused``
   * - ``cg_rx_prach``
     - the same for every PRACH repetition
     - formats 0 to 4; first and second repetition; result ``slot``,
       ``flush`` and ``ring_full``
   * - ``cg_rx_prach_skip``
     - for every occasion skipped because the carrier's previous one runs
     - formats 1, 2 and 3
   * - ``cg_rx_antenna``
     - for every antenna of a published slot
     - lost block; bus-error status
   * - ``cg_rx_counters``
     - at the end of a run
     - cadence, overrun, ring-full, slot-size, bus-error and pulse-error
       counters above zero
   * - ``cg_rx_pool``
     - by ``pool_worst``
     - the worst case of the pool size derivation reached

The PRACH ``flush`` result counts a repetition whose capture ended before the
relock and whose slot the relock then cut. ``prach_relock`` has two such
repetitions and must reach the bin in its own data, which ``make coverage``
checks. ``prach_relock_mid`` cuts the first repetition before its capture
ends, so it has no repetition to sample. In the same way ``ring_stop`` must
reach the ``stopped`` result of a symbol whose ring software has stopped.

Measured on the landing list in Verilator (``make coverage``):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Figure
     - Result
     - Target
   * - receive block lines
     - 3,470 of 3,681 (94.3 %)
     - at least 90 %
   * - receive block branches
     - 3,240 of 3,420 (94.7 %)
     - at least 90 %
   * - downlink block lines
     - 2,786 of 2,950 (94.4 %)
     - at least 90 %
   * - downlink block branches
     - 3,492 of 3,658 (95.5 %)
     - at least 90 %
   * - both blocks merged, lines
     - 6,256 of 6,631 (94.3 %)
     - at least 90 %
   * - both blocks merged, branches
     - 6,732 of 7,078 (95.1 %)
     - at least 90 %
   * - receive cover bins
     - all 56 hit
     - every bin hit or listed with its reason

The receive points left, 391 on the release RTL (211 lines and 180
branches, counted per instance), fall into these groups, which were counted
before the PRACH capture change, when 392 were left:

- The register file's instance in ``tb_rx_regs_hdr`` (137 points), which
  checks the C header's values and writes all ones to every register and
  reads it back, and makes no other access. ``tb_rx_regs`` reaches these
  points in its own instance.
- Arms that Verilator does not count (136 points). An if or case arm that
  ends in a ``return`` inside a function is never counted, although the
  branch points of the same lines show the function's results taken: the
  FFT's rounding and saturation functions (``tba_fft_bf``,
  ``tba_fft_twiddle``, ``tba_fft_writer``), the PRACH CP lengths by format
  (``tba_prach``, ``tba_prach_occ``) and the extended CP length of the timer.
  The half-band kernel's ``half_level`` and the register file's
  ``cfg_reset`` only set parameters at elaboration.
- Arms that a parameter rules out in one instance (30 points): the
  rotation arm of the even FFT stages, the delay loops of the stage whose
  delay is one, the ``widen`` function in the six stages that never call
  it, the arm for a low ``i_live`` of the PRACH half-bands, and the arm with
  neither load nor shift of the DDC's first half-band kernel.
- Checks that fire only on a fault (21 points): the return arms of the page
  census functions of the pool, the window and capture page lists and the
  scheduler's page table (``tba_pool``, ``tba_rx_pages``, ``tba_rxsched``,
  ``tba_sched_pages``).
- Points that one instance misses and another reaches (54 points), mostly
  top-level points that a unit testbench reaches: register accesses that no
  top-level run makes (VERSION, FRAME_STATUS, the ADVANCE and UPPTS limits,
  an invalid RB count or PRACH format at a commit, a write answered SLVERR,
  the placement and CLEAR of rings 1 to 3), a counter at its limit of
  2^32 - 1, RX_ADVANCE above the longest wait, the intake's waiting and
  flush arms, the spare page and drop of the window pages, and the negative
  saturation of the FFT and an NCO quadrant arm, which ``tb_rxfft`` misses
  and the top level reaches.
- Points that the runs above did not reach (14 points). Each is described
  below, and the counts above were taken before the runs named here were
  added.

  - A flush while the intake is in ``IN_ADDR`` or ``IN_LEN``
    (``tba_rxdma_in``). The write master's flush rule sets no limit on the
    cycle in which a flush rises (Bin packer and write master, Flush and
    reset), and ``tb_rxdma:flush_start`` in the landing list reaches both by
    raising the flush 1 to 16 cycles after the first block of a slot is
    taken.
  - A frame that ends with no next frame start while the occasion counter
    runs (``tba_prach_occ``). The count stops there and resumes at the next
    ``sof`` (PRACH extraction, Occasion records). ``tb_prach_occ:nosof``
    reaches it, and since it needs two frames it stands in the release
    list.
  - The drop arm of the packer's FIFO ``u_fifo`` (``tba_rxpack_fifo``). The
    packer ties the FIFO's drop input low, and only the write master's write
    buffer drops, so no stimulus reaches it.
  - The ``i_sop`` arm of the writer's ``last_id_r`` update
    (``tba_fft_writer``). The update is made at the last position of a job,
    and a sample with ``i_sop`` is position 0, so the arm is never taken.
  - The ``start_new`` arm of the window decision (``tba_rxwin``), a window
    start whose record was never decided. A record must reach the window
    unit at least 17 samples before its window starts, and an assertion
    flags a window that starts before its record was decided (Receive pool,
    windows and job queue, Window unit), so no legal stimulus reaches it.

Write master proof
------------------

``formal/rxdma.sby`` checks the write master ``tba_rxdma`` with its intake,
rings, write buffer and AXI engine as they are in the RTL. The harness
``formal/tba_rxdma_fv.sv`` drives the block port, the ring ports and the AXI
slave side freely within the assumptions below, and a bookkeeping model,
``tba_rxdma_order_model`` (in ``dv/unit/rxdma``), follows the slots, the
committed bursts and the responses. The model classifies every address
phase as the oldest committed data burst, as the header of a ring's latest
slot (the address ``BASE + PROD x SLOT_STRIDE`` taken when the slot started)
or as stray, and it routes each response to its burst by the address order. It
reads four signals inside the master: the slot start, the end of each block,
its antenna, and the commit of each data burst with its address and length.

The properties:

- ``p_hdr_after_data``: a slot's header address goes out only when all four
  blocks of the slot are in, no flush cut the slot, no earlier header of the
  slot was sent and every data burst committed for the ring has its
  response. ``p_one_slot`` holds a ring to one slot at a time,
  ``p_b_data_known`` allows no data response for a ring without a burst, and
  ``p_no_stray`` allows no address that is neither a committed burst nor a
  header of an open slot.
- ``p_hdr_slot``, ``p_prod_step``, ``p_prod_hold`` and ``p_prod_clear``: the
  header's response comes while PROD is still the slot's index. PROD moves
  in the cycle after a header OKAY of its ring, by one modulo SLOTS, with the
  sequence number, and otherwise only to zero by a clear. ``p_publish_sf`` and
  ``p_publish_prach`` allow a slot event only after a header OKAY.
- ``p_err_stop`` and ``p_err_quiet``: in the cycle after a header SLVERR or
  DECERR the ring is ERROR, PROD and the sequence number are unchanged and no
  slot event is raised. From then on the ring starts no slot and no address
  of it goes out until ``i_ring_run`` of that ring rises again.
- ``p_drain`` and ``p_drain_bound``: in the first cycle of a flush the model
  counts the work owed (the beats of bursts committed or presented and not
  yet sent, four beats per header still due, and the address phases still to
  present) and sets a budget of one cycle per beat, three per address phase
  and two more. Once the master has had that many cycles of its own in the
  flush (cycles in which it does not wait for a low AWREADY or WREADY or for
  a response), it presents neither AW nor W until the flush ends. The budget
  never exceeds DRAIN_CYC = 128 cycles. At full size at most 81 beats (the
  64-beat write buffer, the beat in the W register and four headers) and
  ten address phases (four queued bursts, the one being presented, counted
  twice in its first cycle, and four headers) can be owed, which gives at
  most 113.
- ``p_w_burst`` and ``p_w_last``: no W beat is presented unless an address
  phase was presented whose burst is not yet complete, and WLAST comes with
  exactly the last beat of the burst of that address. ``p_burst_4k``,
  ``p_aw_fields`` and ``p_w_strb``: at most 64 beats, 16-byte aligned, no
  4 KiB crossing, size 16 bytes, INCR, ID 0, cache 0011, prot 000, full
  strobes. ``p_in_flight``: at most eight bursts between the AW and the B
  handshake, and ``p_queues``: at most eight bursts in each of the model's
  queues. ``p_bready`` and ``p_reset_quiet``: BREADY is high out of reset,
  and no valid or ready is high in reset.

Assumed of the neighbouring units:

- the packer holds a block record stable until it is taken, gives it the
  beat count of its job (3N, (7N + 3) / 4, 210, 35, or 0 when lost) and
  offers the blocks of each ring in antenna order 0 to 3, from antenna 0
  again after a flush
- the slave answers with ID 0, and only a burst whose address and last beat
  were both taken, in order

The sizes are cut down as follows. Symbol blocks have 1 or 2 RBs (2 to 6
beats), and PRACH blocks are lost, so the PRACH rings make slots with headers
only. Each ring has two or three slots, strides up to 8 KiB in multiples of
64 bytes, a base below 4 GiB and at least 24 KiB below the next ring's, and
a consumer index below SLOTS. Each ring's slot stride is also at least
160 bytes (the header and the proof's largest block of 96 bytes) more than
three block strides. Two things call for this. The ring's second size
check passes settings in which 64 + 3 x BLOCK_STRIDE exceeds SLOT_STRIDE
(a fault, reported below and since fixed), and the proof lets a later antenna carry more
beats than the first, which the packer never does. Either way a block could
run past its slot, and the lemma that keeps every committed burst inside its
slot would not hold. The settings do not change after reset, and
the reset is applied once, in the first cycle. The write buffer's RAM and
its output registers and the W data register are cut out, since no property
reads data. The antenna count, the ring count, the queue depths and the
widths come from the packages and are full size.

Results of ``make formal-rxdma``, whose three tasks run side by side:

.. list-table::
   :header-rows: 1

   * - task
     - result
     - wall time
   * - ``prove``, induction (k = 1) with lemmas
     - PASS, unbounded, for every property but ``p_drain`` and
       ``p_drain_bound``, and for every lemma. ``p_aw_fields`` holds by
       construction, since the fields are constants.
     - 147 to 153 s
   * - ``bmc`` (``abc bmc3``), depth 24
     - PASS, ``p_drain`` and ``p_drain_bound`` through step 24
     - 38 to 61 s
   * - ``cover``, depth 28
     - PASS, 3 of 3 reached: a flush drained with bursts owed at its start
       (step 21), a header error stop and a published slot (step 26)
     - 53 to 73 s

The bounded check found one fault of the RTL, since fixed:

- Stimulus: the run bit of a ring rises in the cycle before a header error
  response of that ring arrives, for example when software starts a
  STOPPING ring whose last header is in flight, and a first block of the
  ring waits at the intake. Expected: the ring goes to ERROR and starts no
  slot until its run bit rises again, since the rise came before the error.
  Seen: the ring saw the run level two cycles late, took that rise as a
  restart, left ERROR in the next cycle and started the waiting slot
  (step 27). The register file drops its run bit on ERROR, but only after
  the ring had left it.
- Fix: a ring in ERROR takes a rise of the delayed run level as a restart
  only from its fourth cycle in ERROR. The register file drops RUN from the
  second cycle after the error, so a rise written before that no longer
  counts.

The unit run ``tb_rxdma:err_run_race`` drives this case in simulation. Ring
0 is stopped with its last header in flight and that header is answered
SLVERR. RUN is raised one cycle before the response, in its cycle, or one or
two cycles after it, and the testbench lowers RUN from the second cycle
after the response as the register file does, so the last of these writes
is lost. The next slot's first block either waits at the intake or arrives
zero to three cycles after the response. Each of the 20 cases starts from
reset and checks that:

- the ring reads ERROR in every cycle from the one after the response,
- no burst of the ring goes out and the waiting slot is dropped, since the
  ring is not running,
- PROD and RING_ERR_SLOT hold the failed slot's index,
- a later RUN write restarts the ring, and the next slot is written at the
  failed index and published.

The first fix, a restart only after a low run level inside ERROR, still
failed the ten cases with RUN raised in the response's cycle or one cycle
after it, because the delayed level was still low when the ring entered
ERROR. The ring now takes a rise of the delayed run level as a restart only
from its fourth cycle in ERROR, when the level it sees was written after
the register file's override, and all 20 cases pass. With the former
restart rule (any rise of the delayed run level) on a copy of the RTL, 15
of the 20 cases fail, the first with the ring running two cycles after the
response.

The whole target takes 182 to 203 s of CPU and 148 to 154 s of wall time
(two runs on a machine busy with other jobs), most of it in ``prove``. The
lemmas (``h_*`` in the harness) are proved in the same run as the
properties. Those of the AXI rules tie the model's address, W and response
queues to the AXI engine's tag FIFO, W sequence and burst count, and bound
the W beat count, the shape of every queued burst and of the intake's burst
in progress, the held block record, and the intake's block against its
ring's fill state and slot address. The order properties rest on these
and on the following:

- Queues. The model's committed bursts are the burst queue's entries in
  order, behind the address register's burst in the cycle it is first
  presented (``h_cq_level``, ``h_cq_aw``, ``h_cq_bq``), and each lies
  inside the current slot of its ring (``h_cq_slot``). The bursts in flight
  carry the tag FIFO's header bit and ring (``h_fl_tag``), and a held
  address is the tag FIFO's last entry (``h_aw_wait``).
- Counts. Each ring's PEND equals the model's count, which is the sum of
  the ring's data bursts committed, held in the address register and in
  flight (``h_pend``). The tag FIFO holds a header of a ring exactly while
  the ring is in SL_HDR (``h_hdr_cnt``).
- Phases. The model's slot follows the ring phase, with the antennas done
  against the fill counter (``h_idle``, ``h_fill``, ``h_wait``, ``h_hdr``,
  ``h_dead``), a STOPPED or ERROR ring has no slot (``h_stopped``), and a
  slot's kind matches its ring (``h_tag``). The packer's next antenna
  agrees with the ring's fill counter and the held block (``h_fill_ant``,
  ``h_ant_held``, ``h_ant_next``).
- Addresses. PROD stays below SLOTS, an open slot's index is PROD, and the
  model's slot address is BASE + index x SLOT_STRIDE (``h_prod``,
  ``h_idx``, ``h_known``, ``h_slot_model``). The ring's slot address, each
  stage of the intake's address pipeline and the block in progress agree
  with it (``h_slot_ring``, ``h_mul_op``, ``h_mul_part``, ``h_mul``,
  ``h_slot_new``, ``h_blk_ant``, ``h_blk_off``, ``h_open_addr``,
  ``h_blk_addr``, ``h_in_slot``), and a header in the address register
  carries its ring's slot address (``h_aw_hdr``).
- Run edges. The model's last run level is the ring's first delay stage
  (``h_run_prev``). A halted ring is in ERROR (``h_halt``), and once its
  error is one or two cycles old no rise waits in the ring's delay stages
  (``h_halt_rise``, ``h_halt_seen``), so the ring never restarts on a rise
  the model has not seen.
- Reset. In the first cycle out of reset the queues are empty and every
  ring is STOPPED and idle (``h_fresh``, ``h_fresh_ring``).

With these, plain induction closes. It first closed at depth 6, with
about 240 s of CPU for ``prove`` alone. The lemmas on the stages of the
intake's address pipeline brought it to depth 3 (about 190 s) and then to
depth 1 (about 140 s).

``p_drain`` and ``p_drain_bound`` stay bounded. Their induction needs the
work owed in a flush bounded by the write buffer's level and the W
register, and a measure of that work that falls in every owned flush
cycle. These lemmas are not written. With both properties in the
induction, the step fails on ``p_drain_bound`` at k = 1 and k = 4, and on
``p_drain`` at k = 1 with ``p_drain_bound`` left out. The bounded check
runs to depth 24 rather than 28 to stay within the CI budget, since these
two properties alone took over 80 s to reach step 24 at depth 28 on a
loaded machine. Depth 24 still reaches a flush drained with bursts owed at
its start (the cover's step 21), but the budget of ``p_drain`` is checked
only for the work that can be owed within that depth.

To check that each property and lemma can still fail, we planted one-line
changes in copies of the RTL and ran ``prove`` and the 18 runs that
``tb_rxdma`` had before ``flush_start`` was added (in the team's simulator,
with the checker bound) on each. A failure of ``prove`` is one of its
induction step, since the base case at k = 1 covers the first cycle only.
The simulation column gives the runs that fail and the checker's first
assertions, with their cycle.

.. list-table::
   :header-rows: 1

   * - change
     - ``prove``: assertions that fail
     - ``tb_rxdma``: runs failed, checker's first assertions
   * - header asked for without waiting for the data responses
     - ``h_hdr``, ``p_hdr_after_data``
     - 18 of 18, ``a_hdr`` and ``a_hdr_after_data`` together (cycle 444
       of ``err_run_race``)
   * - PROD advanced by a header error response too
     - ``p_err_stop``, ``p_prod_hold``
     - 3, ``a_err_stop`` and ``a_prod_hold`` (cycle 650)
   * - PROD advanced by two on a header OKAY
     - ``p_prod_step``
     - 18, ``a_prod_step`` (cycle 32 of ``wrap``), then ``a_prod`` and
       ``a_slot_model``
   * - header error leaves the ring STOPPED instead of ERROR
     - ``h_halt``, ``p_err_stop``
     - 3, ``a_halt`` and ``a_err_stop`` together (cycle 650)
   * - slot in DRAIN asks for its header
     - ``h_aw_hdr``, ``h_hdr_cnt``, ``p_hdr_after_data``
     - 2, ``a_aw_hdr``, ``a_hdr_cnt``, ``a_hdr_after_data`` and ``a_drain``
       together (cycle 854 of ``flush_s2``)
   * - intake commits bursts during a flush
     - none, ``prove`` passes. ``bmc`` fails on ``p_drain`` at step 14.
     - 2, ``a_drain`` in ``flush_s2`` (cycle 33,709). ``flush_s1`` fails
       only by the testbench's idle check.
   * - ERROR left on any rise of the delayed run level (the restart rule
       before the fix)
     - ``h_halt``
     - 1, ``a_halt`` in ``err_run_race`` (cycle 651), ``a_err_quiet`` at
       cycle 2,349
   * - bursts not split at the 4 KiB boundary
     - ``h_in_len``
     - 17, ``a_burst_4k``
   * - W sequence started with no burst loaded
     - ``h_w_valid``, ``p_w_burst``
     - 18, the checker in 15 with ``a_w_burst``
   * - WLAST on the first beat of every burst
     - ``h_w_idx_end``, ``h_w_valid``, ``h_wq_ptr``, ``p_w_last``
     - 18, ``a_w_last``
   * - nine bursts allowed in flight
     - ``h_fl_tag``, ``h_levels``
     - 5, ``a_fl_tag`` first in three and ``a_in_flight`` with ``a_pend``
       in two, each with the testbench's own count or a cycle after it
   * - header tagged with the queued data burst's ring
     - ``h_hdr``, ``h_hdr_cnt``, ``h_aw_hdr``
     - 17, ``a_hdr`` and ``a_hdr_cnt``, with ``a_aw_hdr`` in most (cycle 25
       of ``wrap``), then ``a_prod_step``
   * - PEND not lowered by data responses
     - ``h_pend``
     - 18, ``a_pend`` only. No property fails, since the ring then never
       asks for its header.

Of the properties, ``p_one_slot``, ``p_no_stray``, ``p_b_data_known``,
``p_hdr_slot``, ``p_prod_clear``, ``p_publish_sf``, ``p_publish_prach``,
``p_err_quiet``, ``p_drain_bound``, ``p_burst_4k``, ``p_aw_fields``,
``p_w_strb``, ``p_in_flight``, ``p_queues``, ``p_bready`` and
``p_reset_quiet`` were not the first to fail under any of these changes.

The induction work also found a fault of the RTL, since fixed:

- Stimulus: a running ring whose settings give 64 + 3 x BLOCK_STRIDE >
  SLOT_STRIDE and a first block whose padded size Dp is at most
  BLOCK_STRIDE, for example SLOT_STRIDE = 64, BLOCK_STRIDE = 8,192 and
  Dp = 96.
- Expected: the slot is refused with ``slot_size``, by the third slot check
  in section Rings of the receive block interface specification.
- Seen: the ring forms the limit SLOT_STRIDE - 64 - 3 x BLOCK_STRIDE as a
  signed value and compares it with the zero-extended Dp, which makes the
  comparison unsigned. A negative limit passes every Dp, the slot opens and
  its blocks are written past it. A cover on a copy of the harness without
  the restriction on the settings reaches such a slot start at step 4 with
  the example above.
- Fix: the data size is compared with the limit as a signed number, so a
  negative limit refuses every slot. ``tb_rxdma:size`` now ends with a ring
  whose slot stride (192 bytes) is below 64 + 3 x BLOCK_STRIDE and checks
  that every slot of it is refused with ``slot_size`` and none is
  published. On the old RTL that run fails on the checker's ``a_in_slot``
  (a block runs past its slot).

Every property also runs as a concurrent assertion in simulation. The
checker ``tba_rxdma_order_sva`` (in ``dv/unit/rxdma``) instantiates the same
model and is bound to ``tba_rxdma`` by one bind, which the unit and the
top-level testbenches both compile. It names each assertion ``a_`` where the
harness has ``p_``. The order lemmas run there too, each as ``a_``
followed by the lemma's name without ``h_`` (``a_pend`` for ``h_pend``),
fed from the AXI engine, the rings and the intake through the bind. The
lemmas of the AXI rules are not carried over. Software may change a ring's
settings while the ring is stopped, so ``a_prod`` holds only while the ring
is RUNNING or STOPPING and ``a_slot_model`` only while the ring has a slot
in progress. The checker also asserts the assumptions above as
``a_env_blk_hold``, ``a_env_blk_beats``, ``a_env_blk_order``,
``a_env_b_due`` and ``a_env_bid``. The cut-down sizes are not assumed
there. With the checker bound, the 18 runs of the ``tb_rxdma`` landing and
release lists before ``flush_start`` was added and the ``tb_rx_top`` runs
``smoke``, ``slverr_hdr``, ``slverr_data``, ``ring_full`` and ``relock``
pass in both simulators.

Before the order lemmas were in the checker, three changes were run in
these tests:

.. list-table::
   :header-rows: 1

   * - change
     - run
     - assertions that fire first
   * - nine bursts allowed in flight
     - ``tb_rxdma:random_s1``
     - ``a_in_flight`` of the checker and of the RTL in cycle 242,671, one
       cycle after the testbench's own count
   * - ERROR left while the run level is high
     - ``tb_rxdma:errors_s1``
     - ``a_err_quiet`` in cycle 9,431, about 190 cycles before the
       testbench finds a write outside every open slot
   * - ERROR left while the run level is high
     - ``tb_rx_top:slverr_hdr``
     - none of the checker. The scoreboard finds the ring not in ERROR at
       the end of the run.
   * - intake commits bursts during a flush
     - ``tb_rxdma:flush_s1``
     - ``a_drain`` in cycle 32,157, long before the testbench's idle check
       at the end of the run
   * - intake commits bursts during a flush
     - ``tb_rx_top:relock``
     - none. The run passes, so the relock run does not cut a block in
       flight.

Scheduler proof
---------------

``formal/rxsched.sby`` checks the receive scheduler ``tba_rxsched`` with its
two job queues, output register and flush drain as they are in the RTL. The
harness ``formal/tba_rxsched_fv.sv`` drives the pushes of the window and
PRACH units, the tail flag, the FFT's ready and every page port freely within
the assumptions below. A bookkeeping model, ``tba_rxsched_model`` (in
``dv/unit/rxsched``), keeps the jobs of each kind in push order and follows
them into the output register, to the FFT or into the drain. It reads
signals inside the scheduler: the two loads of the output register, the drop
of the drained job and the drain's page returns with their page. The
properties also read the queue counts and pops, the output register's valid
and the drain flag.

The properties:

- ``p_sym_queue`` and ``p_prach_queue``: each queue holds exactly the jobs the
  model has waiting, never more than 16, and takes no push while full unless
  its head leaves in that cycle. ``p_room``: ``o_sym_room`` and
  ``o_prach_room`` are 16 less the jobs waiting in the cycle before.
  ``p_live``: at most 17 jobs of a kind are held, the output register
  included.
- ``p_load``, ``p_out_held`` and ``p_job``: the output register is loaded only
  from a kind with a job waiting, is valid exactly when the model holds a job
  there, and offers the oldest job of its kind with its fields unchanged.
  Since every job leaves the model once, by a hand-off or a drop, no job is
  lost, duplicated or reordered within its kind. Symbol jobs are pushed in
  the order their windows finish, so they go to the FFT in that order.
- ``p_prach_behind_sym`` and ``p_prach_tail``: outside a flush drain, a PRACH
  job is loaded only when no symbol job pushed before that cycle waits, and
  not while ``i_sym_tail`` is high.
- ``p_flush_quiet``: no job is offered in the cycle after a flush cycle.
  ``p_hand_fresh``: no job the flush took goes to the FFT. ``p_drain_page``
  and ``p_drop``: the drain returns the pages of the dropped job in list
  order, none for a lost job, four for a PRACH job and eight for a symbol job,
  and drops only jobs the flush took. ``p_flush_clean``: once the flush and
  its drain are over, no job the flush took is held. A job is taken by a
  flush if it was held in a flush cycle or pushed in one.
- ``p_drain_end``: once a flush starts, its drain ends within 237 cycles,
  not counting the cycles in which a drain return is offered and not taken.
  The drain has ended when ``o_busy`` is low, both queues are empty and the
  output register is empty, so the last dropped job has returned its pages.
  ``p_drain_start`` and ``p_drain_progress`` carry the bound, as described
  below.

The drain bound is derived from the work left, counted in cycles: one per
page the output register's job still has to return (one for a lost job),
nine per queued symbol job and five per queued PRACH job (its pages and its
load), one per queue whose head is still being fetched from the register
file, and one for the idle flag. From the third cycle of the flush no unit
can push, and the work is then at most 8 + 16 x 9 + 16 x 5 + 2 + 1 = 235
(``p_drain_start``), with a symbol job in the output register and both
queues full. From then on every cycle whose drain return was taken, or that
offered none, lowers the work by one or more (``p_drain_progress``), so the
drain ends by cycle 2 + 235 = 237.

The drain's returns come last at the allocator, after those of the FFT, the
window unit and the PRACH unit, and the allocator takes no return in a cycle
with a free from the packer. The proof assumes nothing of these, so the bound
leaves out the cycles they hold the drain off. If each held page return
waits at most L cycles, the drain ends within 237 + 200 L cycles, since it
returns at most 200 pages (17 symbol jobs of 8 and 16 PRACH jobs of 4).
L is not bounded by anything we checked, and in ``tb_rxwin:flush`` a drain
return waits more than three cycles in a row.

The scheduler cannot tell records apart, so a record is seen as the four
jobs the window unit pushes for it. With the properties above, each of these
jobs reaches the FFT once or is dropped by a flush. That the window unit
pushes exactly one job per stream of an admitted record is checked by
``tb_rxwin``, not by this proof.

Assumed of the neighbouring units:

- the window unit promises the four entries of a record only while
  ``o_sym_room`` less its open promises leaves four, pushes a job only
  against an open promise and gives the promise back in the cycle after the
  push. It sees the flush a cycle late and then drops every promise but that
  of a push in that cycle. The PRACH unit does the same with
  ``o_prach_room``, for one or two repetitions at once
- symbol jobs carry ``prach`` = 0 and PRACH jobs ``prach`` = 1
- a flush lasts four cycles or more (the timer gives 1,024) and ends only
  after a cycle with ``o_busy`` low

Nothing is assumed of the FFT's ready, the tail flag, the takes, the returns
or the frees, also for the drain bound.

The sizes are cut down as follows. The page allocator is cut out, so its
ready, staged page and return ready are free inputs and the proof holds
whatever it answers. Jobs are compared on ``prach``, ``lost``, the stream,
two SFN bits and one bit of each page, because the scheduler only carries
the other fields. The allocator's free count and fewest-free figure are
therefore not checked here. The queue depths (16 each), the job width and
the widths of the counts come from the packages and are full size. The
reset is applied once, in the first cycle.

Results of ``make formal-rxsched``, whose two tasks run side by side:

.. list-table::
   :header-rows: 1

   * - task
     - result
     - wall time
   * - ``prove``, k-induction at depth 2
     - PASS, unbounded, every property
     - 68 to 75 s
   * - ``cover``, depth 16
     - PASS, 4 of 4 reached: a PRACH job waiting while a symbol job is
       loaded (step 4), a symbol job handed to the FFT (step 5), a drain
       return held off for two cycles in a row with another symbol job held
       (step 6) and a flush that drops a job with pages while two more are
       held (step 8)
     - 10 s
   * - ``bmc``, depth 12, run by name only
     - PASS, every property through step 12
     - 21 s

The whole target took 70 to 87 s of CPU in the runs with the drain bound,
within the two and a half minutes we aim for in CI. The induction needs lemmas (``h_*`` in the harness): each queue's pointers,
read register and register file against the model's jobs, the output
register and drain index against the model, the job kinds of the model's
entries, the idle flag, the flush marks against the drain, and each unit's
open promises plus the waiting jobs within the depth. With the whole job
compared, the induction step did not finish in 10 minutes and was stopped,
so the compared fields were cut down as above. A bounded check deeper than
12 steps is slow: depth 24 took 270 s of CPU with ``smtbmc bitwuzla``, and
``abc bmc3`` did not finish it in 10 minutes.

To check that each property can fail we ran the bounded check on copies of
the RTL with one line changed:

.. list-table::
   :header-rows: 1

   * - change
     - property that fails first, step
   * - free symbol entries one too many
     - ``p_room``, 2
   * - queue count leaves out the head register
     - ``p_sym_queue``, 4
   * - symbol head not popped when the output register is loaded in the
       cycle of a hand-off
     - ``p_sym_queue``, 6
   * - register file writes swapped between neighbouring entries
     - ``p_drop``, 5
   * - PRACH job loaded without the check of queued symbol jobs
     - ``p_prach_behind_sym``, 4
   * - PRACH job loaded in a window's tail
     - ``p_prach_tail``, 4
   * - hand-off taken during the drain
     - ``p_drop``, 6
   * - PRACH job drained with three pages
     - ``p_drop``, 7
   * - drain returns the page one slot on
     - ``p_drain_page``, 5
   * - job offered during the flush
     - ``p_flush_quiet``, 5
   * - idle flag leaves out the queued jobs
     - ``p_drain_page``, 10
   * - drain ends once the output register is empty, queued jobs left
     - none, and ``prove`` passes on the copy. The drain flag is set by the
       flush in every cycle it is held, and the flush ends only after an idle
       cycle, when both queues are already empty, so the change cannot be
       seen at the scheduler's ports or in its state.
   * - no symbol job loaded during the drain
     - ``p_drain_progress``, 6. ``p_drain_end`` needs 238 steps to fail and
       was not run that deep. ``prove`` stops with a failed induction step on
       ``p_drain_progress``.
   * - PRACH job held by the tail flag during the drain
     - ``p_drain_progress``, 6

``p_live``, ``p_load``, ``p_out_held``, ``p_job``, ``p_hand_fresh``,
``p_prach_queue``, ``p_flush_clean``, ``p_drain_end`` and ``p_drain_start``
were not the first to fail under any of these changes.

Every property also runs as a concurrent assertion in simulation. The
checker ``tba_rxsched_sva`` (in ``dv/unit/rxsched``) instantiates the same
model with the whole job compared, is bound to ``tba_rxsched`` by
``dv/unit/rxsched/tba_rxsched_binds.sv`` in ``tb_rx_top`` and ``tb_rxwin``,
and names each assertion ``a_`` where the harness has ``p_``. It also
asserts the job kinds and the flush rules as ``a_env_sym_kind``,
``a_env_prach_kind``, ``a_env_flush_hold`` and ``a_env_flush_end``. The
admission checker ``tba_rxsched_admit_sva`` keeps the promise model of the
harness and asserts it as ``a_env_admit`` and ``a_env_push``. It is bound to
``tba_rxwin`` in both testbenches and to ``tba_prach`` in ``tb_rx_top`` only,
since ``tb_rxwin`` pushes its PRACH jobs from a model without promises. With
the checkers bound, the ``tb_rx_top`` runs ``smoke``, ``prach0``,
``prach_skip``, ``prach_relock``, ``prach_relock_mid``, ``relock`` and
``pool_high`` and the eleven runs that ``tb_rxwin`` had before
``prach_tail`` was added pass in both simulators.
The drain assertions ``a_drain_end``, ``a_drain_start`` and
``a_drain_progress`` count the work from the queue counts and heads and the
drain index, as the harness does. With them bound, the twelve runs of
``tb_rxwin`` and the ``tb_rx_top`` runs ``smoke``, ``relock`` and
``prach_relock`` pass in both simulators. The other ``tb_rx_top`` runs named
above were not run again.

.. list-table::
   :header-rows: 1

   * - change
     - run
     - assertions that fire first
   * - job offered during the flush
     - ``tb_rx_top:relock``
     - ``a_flush_quiet``, in both simulators
   * - register file writes swapped between neighbouring entries
     - ``tb_rx_top:smoke``
     - ``a_job``
   * - free symbol entries one too many
     - ``tb_rxwin:stall``
     - ``a_room``
   * - PRACH job loaded without the check of queued symbol jobs
     - ``tb_rxwin:prach_path``
     - ``a_prach_behind_sym`` of the RTL and ``a_prach_behind_sym`` of the
       checker, in one cycle
   * - PRACH job loaded in a window's tail
     - ``tb_rx_top:prach0``
     - ``a_prach_not_in_tail`` of the RTL and ``a_prach_tail`` of the
       checker, in one cycle
   * - the same change
     - ``tb_rxwin:prach_path``
     - ``a_prach_not_in_tail`` of the RTL and ``a_prach_tail`` of the
       checker, in one cycle, in both simulators
   * - window unit admits a record with three free entries beside its
       promises
     - ``tb_rxwin:stall``
     - ``a_env_admit`` of the admission checker, before the queue overflows
       and the queue's ``a_no_overflow`` fires
   * - no symbol job loaded during the drain
     - ``tb_rxwin:flush``
     - ``a_drain_progress`` in drain cycle 46, in both simulators. The
       team's simulator goes on after an error and also reports
       ``a_drain_end`` in drain cycle 273 (237 cycles not held off).
   * - drain's return ready tied low
     - ``tb_rxwin:flush``
     - ``a_no_bad_free``, in both simulators, because the allocator takes
       the drain's first page again in every cycle
   * - drain's return ready tied low and its page kept from the allocator
     - ``tb_rxwin:flush``
     - none. The drain assertions count every cycle as held off. The
       testbench fails the flush after 100,000 cycles in both simulators.
   * - PRACH job loaded in a window's tail, with ``a_prach_not_in_tail`` of
       the RTL and ``a_prach_tail`` of the checker removed
     - ``tb_rxwin:prach_tail``
     - the testbench's tail check, in both simulators (cycle 104,071 with
       Verilator, 139,574 with the team's simulator)
   * - the same change
     - ``tb_rxwin:prach_path``
     - the testbench's tail check, in both simulators (cycle 139,227 with
       Verilator, 210,974 with the team's simulator, the first capture that
       the run asks for in a tail)

Mutants
-------

Rows M32 to M47 of ``dv/mutants/mutants.tsv`` are the receive block's share of
the deliberate one-line faults, and test bug T04 of
``dv/mutants/test_bugs.tsv`` makes one window of one stream start a sample
late, which ``tb_rx_top:smoke`` must catch. ``make mutants`` runs them with the
rest.
