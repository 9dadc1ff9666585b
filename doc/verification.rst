Touba-LPHY verification
=======================

Verification approach
---------------------

We check the block against two references written from the interface
specification without reading the RTL. A transaction-level SystemVerilog model
in the top-level testbench predicts every symbol's timing, gating, zeroing and
decoded grid from the register settings, the descriptors and the DDR contents.
A NumPy and SciPy model in double precision (``dv/model/tba_model.py``) takes
that symbol list and the settings and predicts every DAC sample. Where the
specification and the design disagree, the specification decides which one is
fixed.

The split keeps each model small. The SystemVerilog model owns everything that
depends on bus timing (descriptor deadlines, late grids, aborts, counters), and
the Python model owns the arithmetic of the sample path. The Python model also
recomputes the frame structure on its own and refuses a symbol list that
disagrees with it, so a fault shared by the testbench model and the design
is still caught at one of the two.

Sample model
------------

For every transmitted stream symbol the model builds the 30.72 Msps samples
and places them in time. The steps follow the interface specification in
order.

- Bins. Subcarrier k of a carrier with N RBs goes to bin k - 6N + 1 for
  k >= 6N and to bin 2048 - 6N + k below. Bin 0 and the unused bins are zero.
- IFFT. ``x = numpy.fft.ifft(X) * 2048 / 2**S`` with S the number of set
  bits of the carrier's ``CAR_FFT_SHIFT``.
- Cyclic prefix. The last ``cp_len`` body samples come first.
- Window. With W = ``CAR_WIN_LEN``, rising table r and falling table
  f[i] = r[W-1-i], the first W samples become r[i] cp[i] + f[i] s[i], where
  s holds body samples 0 to W-1 of the previous symbol of the same stream.
  s is zero when that symbol was a zero symbol, had ``last_tx`` set, or does
  not end where this one starts. r, f, W and the ramp-down all come from the
  table of the symbol's own frame, also where the previous symbol belongs to
  a frame with another table or W. A table change at a frame boundary
  therefore leaves the old frame's last symbol wholly on the old table, and a
  complementary table (r[i] + r[W-1-i] = 1) keeps the overlap weights at 1.
- Ramp-down. A symbol whose transmission ends at its gate end multiplies its
  last W gated samples by f. When the gate holds fewer than W samples, the
  last entries of f are used.
- Gate. Samples from the symbol start for ``gate_len`` samples are sent,
  everything else of the stream is zero. A zero symbol is transmitted with
  exact zeros and gives a zero suffix.
- Interpolation. Two calls of ``scipy.signal.resample_poly(x, 2, 1,
  window=h)``, with h the specification's half-band taps over 2^18 (HB1, then
  HB2). ``resample_poly`` removes the filter delay, so 122.88 Msps sample 4n
  lines up with 30.72 Msps sample n. A test compares the model's taps with
  the table in the Interpolation section.
- Mixer. The carrier is multiplied by ``exp(j 2 pi phase / 2**32)``. Sample
  0 of the first frame and every earlier sample have phase 0, and
  phase(m + 1) = phase(m) + F, with F the frequency word of the frame that
  sample m belongs to.
- Gain and gate. The stream is scaled by its u1.15 gain and zeroed outside
  its carrier's gate (Ts sample n open means 122.88 Msps samples 4n to
  4n + 3 are open). The two carriers of an antenna are summed.
- Antenna delay. Sample m of antenna a leaves in cycle
  ``4,915,200 - ADVANCE + 4 (m + d_a)`` after the locking pulse, with d_a the
  delay of the frame that sample m belongs to. Where the delay grows at a
  frame boundary the slots between the two frames carry zeros, and where it
  shrinks the last samples of the old frame are dropped.

The symbol list decides which symbols are zero symbols. The model derives
everything else about a symbol from the frame structure, including
``last_tx``, which for the last symbol of a frame is judged with that frame's
own bank, as the symbol record is.

Settings that belong to a symbol (carrier enable, RB count, CP mask, IFFT
shifts, window length and table, TDD pattern and DwPTS) come from the bank of
the symbol's frame. The back-end settings (NCO frequency, gains, antenna
delay, CFR) come from the bank of the frame that the 122.88 Msps sample
belongs to.

One design-internal outcome is outside the model. A symbol handed to the CP
unit after ``t_start - 18`` sends its early samples with the gate closed, so
a test that provokes it must check those samples by other means.

The model does not round or saturate. The accuracy target leaves 60 dB for
the design's rounding, so a capture whose signal saturates anywhere cannot
pass and must not be used for the accuracy check.

Capture format
--------------

A top-level test that checks samples writes a capture directory with three
text files. Cycles are counted from the cycle of the locking pulse. Lines are
free of order inside ``config.txt``, ``#`` starts a comment, and numbers may
be decimal or ``0x`` hexadecimal.

``config.txt`` holds one ``key values`` line per setting. ``bank F`` starts
the settings of frame F (frames counted from the first frame transmitted after
the lock). Later banks inherit every key they do not repeat. A missing or
unknown key, a wrong number of values or a duplicate key stops the checks.

=====================  ======  ==================================================
Key                    Values  Meaning
=====================  ======  ==================================================
``advance``            1       ADVANCE taken at the lock (first bank only)
``sfn_init``           1       SFN of frame 0 (first bank only)
``pulse_cycle``        1       optional, absolute cycle of the locking pulse
``tdd_pattern``        1       REG_TDD_PATTERN, 2 bits per subframe, subframe 0 in [1:0]
``dwpts_norm``         1       REG_DWPTS_NORM in Ts
``dwpts_ext``          1       REG_DWPTS_EXT in Ts
``ant_delay``          4       delay of antennas 0 to 3 in 122.88 Msps samples
``cfr_bypass``         1       REG_CFR_CTRL[1:0], 3 bypasses both stages
``cfr_thresh``         2       threshold amplitude of stages 0 and 1, s2.13
``cfr_pulse_len``      1       pulse taps in use
``cfr_pulse``          128     64 taps as I Q pairs, s1.14
``carC_enable``        1       carrier C enabled (C is 0 or 1)
``carC_n_rb``          1       RB count N
``carC_cp_mask``       1       CAR_CP_MASK, bit per subframe, 1 is extended CP
``carC_fft_shift``     1       CAR_FFT_SHIFT
``carC_win_len``       1       window length W, 0 to 64
``carC_win``           64      rising window table, u1.15
``carC_nco_freq``      1       CAR_NCO_FREQ, unsigned 32 bits
``carC_gain``          4       gain of the carrier on antennas 0 to 3, u1.15
=====================  ======  ==================================================

``symbols.txt`` has one line per transmitted stream symbol,
``SYM car ant sfn subframe symbol dac_start cp_len gate_len last_tx zero``,
where ``dac_start`` is the cycle of the symbol's first CP sample at the port
of antenna ``ant``, antenna delay included. A non-zero symbol is followed by
a ``GRID`` line and 12N decoded subcarrier values as ``I Q`` pairs in s2.13,
RB 0 first, in decimal, over as many lines as the writer likes. A zero
symbol may omit its grid.

``dac.txt`` has one line per valid DAC cycle,
``cycle i0 q0 i1 q1 i2 q2 i3 q3``. The checks require the cycles to lie on the
4-cycle grid of the frame start and to follow each other without a gap.

Checks on a capture
-------------------

``check_accuracy.py DIR`` is for captures with both CFR stages bypassed and
refuses any other. ``check_cfr.py DIR`` needs CFR on in at least one bank.
Both print a table per antenna, one ``FAIL:`` line per problem and a final
``RESULT: PASS`` or ``RESULT: FAIL``, and exit non-zero on failure. A file
that cannot be read or parsed is a failure.

Both scripts first compare the symbol list with the frame structure that the
model derives from ``config.txt``. Every listed symbol must start at a symbol
start of its carrier, carry the SFN, subframe, symbol, CP length, gate length
and last-transmitted flag that the configuration gives, appear once, and come
with a grid of 12N values. Every transmitted stream symbol that lies wholly
inside the captured cycles must be listed.

.. list-table::
   :header-rows: 1
   :widths: 15 65 20

   * - Figure
     - Definition
     - Limit
   * - accuracy
     - ``10 log10(sum |ref|^2 / sum |ref - dut|^2)`` per antenna over the
       samples with a gate open
     - capture SNR of the Accuracy section
   * - sample error
     - ``|ref - dut|`` of every sample, gated or not
     - sample error of the Accuracy section
   * - symbol error
     - mean ``|ref - dut|^2`` over each listed stream symbol at its antenna
       (every symbol of both carriers on every antenna), reported as the
       symbol's SNR against its floor
     - symbol error power of the Accuracy section
   * - exact zeros
     - DUT samples where no carrier gate is open on the antenna
     - all zero
   * - PAPR
     - level of ``|x|^2 / mean |x|^2`` exceeded with probability 1e-4, per
       antenna over the gated samples
     - at most 8.5 dB
   * - added EVM
     - rms(DUT - ref) / rms(ref) of the demodulated loaded subcarriers, per
       antenna and carrier
     - at most 5 %

The symbol figures are what catch a local fault. A symbol moved by one
30.72 Msps sample drops to an SNR near 0 dB, and one stale or duplicated
sample shows as an error of hundreds of LSB, while the whole-capture figure
of a long capture may stay above 60 dB. ``check_accuracy.py`` prints a
second table with the worst symbol of each antenna (carrier, frame,
subframe, symbol, SNR, floor and largest error) and one ``FAIL:`` line per
symbol over a limit. A symbol is judged where its gate starts, so a symbol
that the capture cuts at its end is judged on the samples it has. Symbols
shorter than 64 samples get no SNR figure, but every one of their samples is
held to the sample bound.

An antenna whose reference is zero throughout (all its grids empty or its
gains zero) has no accuracy figure. It passes only if every captured sample
is exactly zero as well, and the table shows its SNR as ``inf``.

PAPR needs at least 100,000 gated samples per antenna, about 1 ms of
transmission. A shorter capture fails the CFR check instead of passing it on
too few samples.

For EVM both the DUT output and the model output without CFR are demodulated
the same way. The NCO phase is removed sample by sample, an 8192-point FFT
(15 kHz bins at 122.88 Msps) is taken over each complete symbol starting in
the middle of its CP, and the subcarriers whose grid value is non-zero are
kept. Symbols cut by a gate and zero symbols are left out. Because the two
signals go through identical processing, the interpolators' passband ripple
and the window cancel, and only what CFR (and rounding) added remains.

Long runs
~~~~~~~~~

A run of 20 frames (about 98 million cycles, 24.6 million samples per
antenna) cannot keep a capture. The testbench's ``stream_check`` writes it in
pieces instead, and ``check_stream.py RUN_DIR`` checks each piece while the
simulation goes on.

- Piece k is written as ``RUN_DIR/stream/NNNNN_config.txt``,
  ``NNNNN_symbols.txt`` and ``NNNNN_dac.txt`` in the capture format, then
  ``NNNNN_ready`` with the line ``piece k from LO to HI own A B`` (cycles
  from the locking pulse). The checker waits for the ready file, so it is
  written last. While the simulation runs, a ready or end file whose line
  does not parse yet is taken as still being written, and the checker polls
  it again.
- Pieces are one million cycles long and overlap by 50,000 cycles, more
  than the longest symbol plus the largest antenna delay. A piece owns the
  cycles from the end of the previous piece's own range up to 50,000 cycles
  before its end (the last one up to its end). Samples are counted, and
  symbols judged, only in the piece that owns them, so each is checked
  exactly once with all of its samples present.
- Each symbol list holds every symbol whose gate ends less than 50,000
  cycles before the piece, so the first symbols of a piece find the
  predecessor whose suffix they overlap.
- The checker applies every check of ``check_accuracy.py`` to each piece,
  deletes the piece (it keeps the first failed one for a look), and adds up
  the per-antenna sums.
- After the last piece the testbench writes ``RUN_DIR/stream/end`` with
  ``end pieces N cycles C``. The runner writes ``simulation_exit`` when the
  simulation stops. The checker prints ``RESULT: PASS`` only if it checked N
  pieces with no failure and found the end marker. A run that stops without
  the marker, or leaves a numbered piece out, fails.

The summary gives, per antenna, the gated and zero samples, the whole-run
SNR, the largest sample error and the symbols checked, the symbols checked
per stream, the worst symbol of each antenna, the number of pieces and the
cycles run. A piece takes the checker about 2.5 s, against about 10 s for
the simulator to run its million cycles.

Settings switch of the peak cancellation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``check_cfr_switch.py DIR`` needs CFR on and at least two frame banks. It
runs a model of the Peak cancellation section on the capture (the peak rule,
four generators per stage and antenna with their rest time, the pulse sum
rounded half up and subtracted) and compares every sample. The stages are
fed the model's own sample rounded as the mixer rounds it. Each stage of each
antenna takes threshold, bypass, pulse length and pulse table of frame f at
that antenna's frame marker (sample 0 of frame f leaving with frame f's
delay), and a peak takes its whole pulse from the settings in force at its
own sample. A sample may differ from the model by the sample bound of the
Accuracy section plus 6 LSB for the CORDIC. The switch must show in the
first stage that is on in some bank, and in a later stage that is on in
every bank with its threshold below that of every earlier stage that is on,
because such a stage takes peaks of its own. The check fails if an antenna
has no peak within 200 samples of a frame marker in one of these stages, or
if one of them has no matched peak with the settings of each frame, because
such a run cannot show the switch.

The model cannot decide a peak whose comparison with a neighbour or with the
threshold is closer than the input error the stage allows for: 9.5 LSB for
stage 0, and for stage 1 9.5 LSB where stage 0 is bypassed and 15.5 LSB where
it is on. Such a decision is ambiguous. We leave unsettled the samples it can
change, its own pulse and the pulses of later peaks that find at most one
generator free while it holds one, and in stage 1 also the peaks that fall
in samples left unsettled by stage 0. Every settled sample must match. An
unsettled sample that differs is excused and counted, and the check fails if
more than 1 % of an antenna's transmitted samples are excused. The summary
gives per antenna the ambiguous decisions, the threshold ties among them,
the unsettled and excused samples, and the matched peaks of each checked
stage in the 200 samples before and after each marker.

In ``cfr_switch_s1`` stage 1 finds about 7,800 peaks per antenna, skips about
480 of them, and the samples it leaves unsettled are about 14 % of the
transmitted ones. The low second threshold puts peaks between the markers of
the four antennas. On the model, a stage 1 that switched at antenna 0's
marker on every antenna, or 42 samples early (when the marker enters
stage 0), differs from it by more than the tolerance on 5 to 44 settled
samples of each of antennas 1, 2 and 3, so the run catches both.

``tba_model.Model.zero_regions(ant, lo, hi)`` returns the DAC slot intervals
with no gate open on an antenna. Both checks assert exact zeros there, which
covers the guard period after DwPTS, uplink subframes, disabled carriers and
the time before the first symbol after the lock.

The self-tests in ``dv/model/test_model.py`` check the model itself and run
in seconds under pytest. They cover the bin mapping, the IFFT scale, the CP
and window arithmetic on hand-computed values, the symbol tables of FDD, the
four normal-CP special subframes and extended CP, the config parser, the NCO
phase and the delay change rule, the interpolator alignment, and the checks on
synthetic captures made by the model with known impairments (white noise of
known power for the SNR figure, a 2 % gain error for EVM, Gaussian and
constant-envelope signals for PAPR, a sample leaked into a gap, a wrong and a
missing symbol line, an antenna whose gain is zero, a hard clip at 8 dB for
the CFR check, and a capture across a frame boundary with RB count, window,
NCO, gain and antenna delay changes). Four planted faults (output one sample
late, I and Q swapped, window missing, NCO sign flipped) must each fail the
accuracy check.

Further self-tests hold the per-symbol and per-sample checks to their
purpose. A clean synthetic capture passes with its worst symbol well above
its floor. One symbol moved by one 30.72 Msps sample (four port samples)
inside a run of symbols, one duplicated sample and one stale sample (the
sample one symbol earlier) must each fail with the symbol named, the last
two while the whole-capture SNR stays above 60 dB. A capture cut into
overlapping pieces must give ``check_stream.py`` the same sample and
symbol counts as the whole capture, a stale sample in one piece must fail
it, and a run without its end marker must fail. The window tests compute
the first symbol of a frame after a change of table and W by hand, both
windows from the new table, for a 32-tap to 64-tap raised cosine (whose
weights must sum to 1 at every sample, where the old frame's table would
cut the suffix and reach 1.54) and for a 64-tap raised cosine to a 48-tap
linear ramp. The accuracy limits must match
``error_budget.py``. The peak-cancellation model is checked by hand on one
real and one complex peak, a plateau, a generator held for its rest time and
a peak one sample before a delayed antenna's marker, and the switch check
must pass a synthetic capture made by that model and fail one whose delayed
antennas switch at antenna 0's marker. ``check_cfr_exact.py``, the same
comparison for captures with one bank, must pass that capture and fail the
early switch, one sample moved by 40 LSB and a capture with CFR bypassed.

Test plan
---------

Units
~~~~~

Each unit test compares the unit with a model of its own section of the
interface specification, on directed cases first and then random ones on
fixed seeds, with assertions on. The table gives what each test must cover.

==============  ==============================================================
Unit            Cases
==============  ==============================================================
tba_fft         bit-exact output against a fixed-point model of the specified
                scaling and rounding, and against ``numpy.fft`` within the
                rounding bound, back-to-back jobs, saturation counter, job
                named by each saturation among back-to-back jobs
tba_sched       earliest-deadline order, ties by stream, zero jobs at the grid
                and start deadlines, page allocation under offset carriers
                (pool high-water mark), flush, and a play, symbol request or
                start due in the flush cycle (none offered after it)
tba_dma         ring order, tail capture at the descriptor deadline, invalid
                descriptors, burst rules, eight reads in flight, status
                writes, abort, random latency and back-pressure, an abort
                pulse on an idle ring (nothing changes), and the ring stop
                output in every run (one pulse per stop of a running ring by
                an abort or a low enable, none for a flush)
tba_grid        compression rounding and saturation (32703, 32704, 32767,
                -32768), bin mapping, slot release after a dropped fetch
tba_timer       symbol records, TDD and DwPTS cut, commit cut-off, pulse
                errors, relock
tba_cpw         CP, window overlap across CP changes, ramp-down, window table
                change at the frame marker, table loads restarted before
                their last tap
tba_mix         NCO phase, gain, gate, carrier sum saturation, delay change
tba_cfr         peak rule, lowest free generator and skips, pulse lengths 1
                to 64, threshold, bypass and table switch at each antenna's
                marker, relock, a pulse load restarted across a marker, PAPR
                and added EVM on OFDM-like input
tba_dac         port word of every sample, zeros for closed gates, drains and
                restarts, power, peak and clip meters
tba_duc         impulse and random streams against a model of both filters,
                stream independence, saturation, relock
tba_regs        register map and access types, shadow and commit, commands,
                interrupts, counter saturation, table load and its restarts,
                held table writes, a table write held across a restarted
                load, a doorbell behind a held table write, reset in mid-load,
                random back-pressure
==============  ==============================================================

Top level
~~~~~~~~~

Top-level tests run the whole block with the DDR model (random latency up to
2 us and random back-pressure), the frame pulse model and the DAC monitor.
The scoreboard compares the symbol list and the counters with the
SystemVerilog model during the run. Afterwards the run writes a capture and
the runner calls ``check_accuracy.py`` (CFR bypassed) or ``check_cfr.py``
(CFR on) on it. A run passes only if the simulation and the check both pass.

Most runs last about one million cycles and cover two or three subframes
after a quick lock (ADVANCE near its maximum). Runs that change settings at
a frame boundary last a little over one frame. The 20-frame timing runs are
a target of their own, run before a release (see Run lists).

====================  =========================================  ==================
Test                  Stimulus                                   Capture check
====================  =========================================  ==================
``smoke``             one carrier, 100 RBs, FDD                  accuracy
``full_accuracy``     both carriers, 100 RBs, one extended-CP    accuracy
                      subframe per carrier, W = 32 on carrier 1
``rand_timing``       random RB counts, CP masks, NCO, gains,    accuracy
                      TDD pattern, DwPTS and antenna delays
``cfr_papr``          both carriers, CFR on at 8 dB              PAPR and EVM
``reset_relock``      reset with reads in flight, new lock       accuracy
``late_desc``         descriptors made visible at their          none
                      deadline and one cycle after
``cp_ext_win``        normal and extended CP meeting with        accuracy
                      W = 64
``dwpts_guard``       TDD with special subframe 0, W = 64,       PAPR, EVM, zeros
                      CFR on
``reconfig_6_100``    carrier 0 from 6 to 100 RBs at a frame     accuracy
                      boundary while carrier 1 runs, DwPTS
                      24144 Ts
``win_table``         window tables and W of both carriers       accuracy
                      changed at a frame boundary while both
                      carriers transmit
``cfr_switch``        CFR thresholds, pulse and length changed   CFR model, sample
                      at a frame boundary, delays 0 and 63       by sample
``win_table_full``    one tone per symbol at 0.79 of full        accuracy, no
                      scale, W from 32 to 64 taps (carrier 0)    saturation event
                      and 64 to 24 (carrier 1) at a frame
                      boundary
``relock_quick``      relock in mid-symbol with CFR at 6 dB      CFR model, sample
                      above the RMS, a pulse inside the drain,   by sample
                      new lock as soon as the flush ends; the    (accuracy with
                      runs ``relock_quick_bypass`` (CFR          CFR bypassed)
                      bypassed) and ``relock_quick_max``
                      (ADVANCE at ADVANCE_MAX, new window and
                      pulse tables at the first commit, 16
                      cycles after the lock) vary it
``cfr_switch_s1``     stage 0 bypassed, stage 1 threshold,       CFR model, sample
                      pulse and length changed at a frame        by sample
                      boundary, delays 0, 63, 17 and 40
``stress_s1`` to      three to five locks in one run, each       accuracy (s1, s3)
``stress_s4``         relocked at a random point (first 200      or CFR model,
                      cycles, before the first frame start,      sample by sample
                      inside a symbol or anywhere in subframe    (s2, s4), of the
                      0), pulses inside the drain and at the     last lock
                      earliest lock, ring aborts, table writes
                      held by the table load with doorbells
                      behind them, CFR on and off, random banks
                      and DDR knobs
``crand_s1`` to       constrained-random banks for two frames    accuracy
``crand_s8``          (RB counts, carriers up to the band
                      edges and at the closest spacing, CP per
                      subframe and carrier, FDD and TDD with
                      special subframes 0 to 3, W, delays,
                      gains), the second committed while
                      traffic runs, doorbells before, at and
                      after their deadlines, random DDR
                      latency and back-pressure
``frame_changes``     carrier 0 from 6 to 100 RBs with its IFFT  accuracy, no
                      shifts, W from 0 to 64 and a new NCO,      saturation event
                      carrier 1 at 0.79 of full scale from a
                      32-tap raised cosine to a 16-tap linear
                      ramp with a new NCO, delays growing and
                      shrinking, a missing and a bad pulse,
                      all at one frame boundary
``cfr_switch_both``   both CFR stages on, thresholds, pulse      CFR model, sample
                      and length changed at a frame boundary,    by sample
                      delays 0, 63, 17 and 40
``stop_by_enable``,   one carrier, reads of 983 cycles, the      counters 0,
``stop_by_abort``     ring stopped by RING_CTRL = 0 or 3 while   statuses, zero
                      a grid burst is in flight                  output
``abort_idle_ring``   descriptors for symbols 0 to 5 on a ring   accuracy of
                      never enabled, an abort pulse after        symbols 3 to 5,
                      symbol 3's acceptance, then enable and     statuses, no
                      doorbell before its deadline               grid late count
``flush_abort_grid``  an abort and a relock while a grid burst   accuracy of the
                      is in flight, a new lock with symbol 0     new symbols 1 and
                      missing (``_c1`` in the release list for   2, zero symbol 0
                      carrier 1)
``flush_abort_runs``  aborts of running rings at fixed times     counters,
                      around a relock, random banks and read     statuses and
                      latency (seeds 304 to 307 in the release   samples per
                      list)                                      stream
``flush_idle_ring``   a relock 0 to 3 cycles after a record      flush ends at
                      with idle rings                            r + 1,027 exactly
``reset_on_cadence``  a reset on each of the four cadence        every valid and
                      phases                                     ready low in reset
====================  =========================================  ==================

Window table changes are checked by the model, which takes both windows of
a symbol from its own table and W. In ``win_table`` and ``win_change`` the
old frame's table applied to the suffix leaves errors of thousands of LSB
at the port around symbol 0 of the new frame. ``win_table_full``
adds data near full scale: every symbol is one tone at bin 64 (magnitude
26,000 LSB), so the CP of symbol 0 equals the kept suffix and a
complementary table gives that suffix back unchanged. With the old frame's
table, carrier 0's overlap weights would reach 1.54 and the samples would
saturate. The run must count no saturation event. ``cp_ext_win`` keeps one
table and covers the overlap across CP types only.

The quick relock runs relock in the middle of the last symbol of a special
subframe, where no IFFT job or read is left and the units drain within a few
hundred cycles, so the timer alone must hold the flush for FLUSH_DRAIN
(1,024) cycles. They check that:

- every ``STATUS`` read taken up to the relock cycle plus FLUSH_DRAIN shows
  the flush busy, and none shows the block locked before the new pulse, so
  the pulse 600 cycles after the relock is ignored,
- the block is locked 100 cycles after the new pulse, and with
  ``+advance_max`` the commit is no longer pending,
- ``o_dac_valid`` is low from the relock cycle plus L_OUT + 3 (the old
  stream's last beat leaves the CP unit two cycles after the relock) until
  after the new pulse, and every port word from then on is exactly zero
  up to the first gate of the new first frame,
- the scoreboard passes for both locks, and the second lock's capture
  passes the peak-cancellation model sample by sample, or the accuracy
  check with CFR bypassed,
- every error counter (0 to 6) reads zero at the end, and no assertion
  fails, those of ``tba_cfr`` included.

The stress runs repeat a relock three to five times in well under a million
cycles, at points drawn from the seed, and check every lock on its own:
the scoreboard up to the relock, ``STATUS`` through the drain, the lock
cycle read back from ``TIME``, the event counters against the model once
the flush has drained, and the port between the locks. The last lock runs
to its end and gets the capture check. The two simulators draw different
plans from the same seed. ``stress_s1`` and ``stress_s2`` are in the landing
list, ``stress_s3`` and ``stress_s4`` in the release list.

The accuracy target names 16QAM and 64QAM grids as well as QPSK. Software
draws the modulation order of every descriptor at random, so each capture
holds all three.

Run lists
~~~~~~~~~

Each testbench has a landing list (``.tests``) and may have a release list
(``.release``) beside its file list, one run a line as
``name seed +plusargs @words``. ``make ci`` runs the landing lists and
``make regress`` both, so a release runs every line.

- The landing list holds every distinct case once, with the seed it has
  always had. The other seeds of a case (``crand_s2`` to ``s8``,
  ``rand_timing_b`` and ``rand_timing_c``, the unit runs ending in ``_s2``
  or ``_s3``) stand in the release list.
- A run of a frame or more carries ``@in=verilator`` or ``@in=sim`` in the
  landing list and runs there in that simulator alone. Each block keeps at
  most three such runs per landing. The downlink's are ``crand_s1`` and the
  two runs that gather the single-change frame-long cases,
  ``frame_changes`` and ``cfr_switch_both``, all in Verilator for their
  coverage. The single-change runs (``reconfig_6_100``, ``win_change``,
  ``delay_change``, ``win_table``, ``win_table_full``, ``cfr_switch`` and
  ``cfr_switch_s1``) are in the release list. The receive block's are
  ``prach_x2`` and ``reconfig_small`` in the team's simulator and
  ``pool_worst`` in Verilator. Four of the downlink's sub-cases
  cannot share the two gathered runs, because each carrier takes one
  window change per commit and carrier 0 takes the RB change, so they run
  in the release list only: a table change at an unchanged window length
  (``win_change``, carrier 1), a table change from a non-zero length
  (``win_table``, carrier 0), a window growth at full scale with two
  full-scale carriers summed on one antenna (``win_table_full``), and a
  stage 1 switch while stage 0 is bypassed (``cfr_switch_s1``).
- ``make regress`` ignores ``@in=`` and runs both lists in both simulators,
  the 20-frame runs included, and the receive block's release runs.
  ``make timing20`` and ``make rx-release`` run parts of it in the team's
  simulator alone.
- A line ``@quick-build`` builds the testbench's Verilator model without C++
  optimization. It is set for the unit testbenches whose runs take seconds,
  where the optimized compile took minutes.

The runner prints the lines that a landing list keeps to the other
simulator, so none is left out unseen. Line and branch coverage and the
cover bins are measured on the landing list's Verilator runs. A bin that
only the release list reaches is marked ``release`` in
``dv/cover_unmet.txt``.

Coverage
~~~~~~~~

Line and branch coverage comes from Verilator running the same testbenches,
unit and top level, with a target of 90 % of the RTL's lines and branches for
the downlink block, for the receive block and for both merged.
The testbenches, the macro simulation models and the simulator's standard
package are built without line and branch points (``rtl/lint/coverage.vlt``),
and every exclusion there carries its reason. The functional bins below are
counted by the same builds as covergroups and cover properties.

``make coverage`` gives the line and branch figures three times: for the downlink
block, for the receive block and for both merged, each against 90 %. A run's
data belongs to the block of its testbench, decided from the file lists:

- A testbench belongs to the receive block when the receive block's file list
  (``rtl/tba_rx.f``) holds every RTL file it compiles and the downlink's
  (``rtl/tba.f``) does not hold them all. These are ``tb_rx_top`` and the
  unit testbenches of the receive block's own units.
- Every other testbench whose RTL files are all in the downlink's list
  belongs to the downlink block. The unit testbenches of shared modules
  alone (``tb_fft``, ``tb_ram``) are among them.
- A testbench that fits neither stops the report.

A point is counted per instance and carries the testbench's hierarchy, so the
shared modules (the FFT, the pool, the RAM wrappers, the half-band and NCO
parts) count in each block through their own instances, and the two blocks'
points add up to the merged figure, which the report checks. It also fails
when a block has no data, when a line or branch point of a block lies in a
module outside that block's file list, and when a run of the landing list
left no data and is not a known failure. The merged and per-block data and
the annotated sources are written to ``build/coverage``. The figures are in
the README and in the receive block's verification plan.

Formal and mutants
~~~~~~~~~~~~~~~~~~

SymbiYosys proves that the page allocator (at eight pages) never gives a
page twice, frees none twice and loses none, and that in the scheduler with
its full 32-job table no job waits past its start deadline and every start
is taken by T - START_LEAD. Each of these properties also runs as
concurrent SVA in simulation.

A third proof, ``handoff``, covers the scheduler's hand-off to tba_cpw. It
builds tba_sched with its full job table, the real hand-off and page table,
and cuts out the deadline-order choice, the page allocator and the grid and
start deadline flags. Their outputs are free, so the proof holds for any
head, staging set or deadline miss they produce. The job table has no
smaller configuration, because its size comes from the package. We prove by
k-induction at depth 3, an unbounded proof:

- per stream, jobs are handed off in the order they were created, each
  hand-off carries its symbol's fields, and the handed symbol starts before
  every other job of its stream still in the table
- at most one job per stream waits with a complete grid (``a_slot_owner``),
  and a zero notice never names a job whose start was taken
- a created job leaves the table only by its hand-off or a flush, and is
  handed off at most once, a finished job with the pages of its start and a
  zero job with no pages
- when the hand-off is idle and the oldest job of a stream is done, or zero
  with its notice sent, it is picked in the same cycle
- no symbol request, start or play is offered from the flush cycle until the
  drain ends (``p_flush_quiet``, ``a_flush_quiet`` in the RTL)

The environment is constrained as follows, and every other input is free:

- tba_grid takes a start in the cycle it is offered, and tba_fft reports
  one done per start taken
- tba_dma reports a complete grid only for a job that waits or still owes
  its zero notice, and only while the stream's slot is free or already that
  job's, and it reports a read error only for a grid it has not delivered
- the slot counts as free again once the job's start is taken, its zero
  notice goes out, its descriptor fails, its carrier aborts, a flush comes
  or the job leaves the table, which is earlier than tba_dma frees it and
  so allows more behaviour
- the record in the intake register starts after every symbol of its
  carrier still in the table, which holds because the timer issues the
  records of a carrier in time order

The induction needs lemmas on the internal state, asserted in
``formal/tba_sched_handoff_fv.sv``: the jobs of a stream still to be handed
off occupy consecutive table positions from the hand-off pointer, with
consecutive tickets, only flushed jobs remain while a flush drains and
they hold no request or start, the
start, fetch and play registers name jobs in the matching state, the symbol
times of a carrier rise in table order, and the page table holds the pages
of a watched job from its start on. The three deadline properties of the
progress proof do not hold with free deadline flags and are removed from
this proof.

To check that the proof can fail we ran it on copies of the RTL with one
line changed. With each change below the induction fails, and a bounded run
of the properties alone, with the lemmas removed, fails as listed.

.. list-table::
   :header-rows: 1

   * - change
     - property that fails first, step
   * - hand-off fetches the position after its pointer
     - ``p_hand_once`` and ``p_hand_kind``, 7, and with those two and
       ``p_no_loss`` removed, ``p_hand_order``, 7
   * - play left valid after it was taken
     - ``p_hand_once``, ``p_hand_order`` and ``p_hand_kind``, 8
   * - creation pointer steps by two
     - ``p_no_stall``, 8
   * - hand-off pointers not cleared by a flush
     - ``p_no_stall``, 12
   * - job left waiting after its abort notice
     - ``p_grid_holder``, 7, and with it removed, ``p_one_grid``, 8
   * - zero job freed by its notice
     - ``p_no_loss``, 6

A finished job that is dropped when a grid is reported for it is not caught,
because the environment never reports a grid for a finished job.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - wall time
   * - ``handoff`` task ``prove``
     - PASS, k-induction
     - 43 s
   * - ``handoff`` task ``cover``, depth 14
     - PASS, 5 of 5 reached: a zero hand-off (step 7), a job flushed while
       running (step 9), the next grid of a stream while its job runs
       (step 8), a second hand-off of one stream (step 10), a finished
       hand-off (step 12)
     - run alone after ``prove``

Every property of the hand-off proof also runs as concurrent SVA in
simulation. The checker ``tba_sched_handoff_sva`` (in ``dv/unit/sched``) is
bound to the module ``tba_sched``, so the unit testbench and the top-level
testbench both carry it. The harness and the checker instantiate the same
bookkeeping model, ``tba_sched_handoff_model`` (also in ``dv/unit/sched``,
and read by the proof from there). It is reset with the scheduler and holds
a pending, a started and a running bit and a ticket per job, the creation
count per carrier and the hand-off count per stream, and the slot model of
the grid reports. Its outputs are the state the properties read, so the
proof keeps its immediate assertions and the checker its concurrent ones.
Only the proof reads the running bits. The page record is
kept outside the model. The harness watches one freely chosen job for its
pages, whereas the checker keeps the pages of all 32. The checker's
assertions are disabled in reset and take the harness's names with ``a_``
for ``p_``. The induction lemmas (``h_*``) are not carried over.

.. list-table::
   :header-rows: 1

   * - proof
     - simulation
     - checked
   * - ``p_hand_once``
     - ``a_hand_once``
     - a handed-off job was created and not yet handed off or flushed
   * - ``p_hand_order``
     - ``a_hand_order``
     - a stream's hand-offs follow the creation order of its jobs
   * - ``p_hand_time``
     - ``a_hand_time``
     - every other job of the stream still in the table starts later
   * - ``p_hand_fields``
     - ``a_hand_fields``
     - start time, CP, gate, last-symbol flag and W match the symbol table
   * - ``p_hand_kind``
     - ``a_hand_kind``
     - a finished job goes with the pages of its start, a zero job that was
       never started goes with no pages after its notice
   * - ``p_no_loss``
     - ``a_no_loss``
     - the jobs in wait, run, done or zero are exactly the pending jobs
   * - ``p_no_stall``
     - ``a_no_stall``
     - the oldest done or zero job of a stream is picked when the hand-off
       is idle
   * - ``p_one_grid``
     - ``a_slot_owner`` (in the RTL)
     - at most one waiting job per stream holds a complete grid
   * - ``p_grid_holder``
     - ``a_grid_holder``
     - a waiting job with a complete grid holds its stream's slot
   * - ``p_zero_unstarted``
     - ``a_zero_unstarted``
     - no zero notice names a job whose start was taken
   * - ``p_start_pages``
     - ``a_start_pages``
     - a start carries the pages staged when it was issued
   * - ``p_flush_quiet``
     - ``a_flush_quiet`` (in the RTL)
     - no symbol request, start or play from the flush cycle until the drain
       ends

In simulation the slot model and ``a_grid_holder`` see the real tba_dma at
the top level, so that assertion also checks the proof's assumption on grid
reports there. The other assumptions are not checked by this checker.
``a_start_taken_at_once`` and ``a_job_done_known`` in the RTL check that a
start is taken at once and that a done names a running job.

The checker passes the 18 runs of ``tb_sched`` in both simulators and the
top-level runs ``smoke``, ``relock``, ``bus_err`` and ``full_load_short``
in the simulator. The top-level runs in Verilator build it from the same
file list but were not run with it yet. To check that it can fail we ran it on copies of the RTL
with three of the one-line changes above. Every run fails, with the
assertions below firing first.

.. list-table::
   :header-rows: 1

   * - change
     - run
     - assertions that fire first
   * - hand-off fetches the position after its pointer
     - ``tb_sched:aligned_grid_at_deadline``
     - ``a_hand_order``, ``a_hand_time`` and ``a_hand_kind`` at the first
       wrong hand-off, in the same cycle as the testbench's own order check,
       then ``a_no_loss``
   * - hand-off fetches the position after its pointer
     - ``tb_top:smoke``
     - ``a_hand_once``, ``a_hand_order``, ``a_hand_fields`` and
       ``a_hand_kind`` at the first hand-off, with tba_cpw's
       ``a_start_aligned``
   * - play left valid after it was taken
     - ``tb_sched:aligned_grid_at_deadline``
     - ``a_hand_once``, ``a_hand_order`` and ``a_hand_kind`` one cycle after
       the first hand-off, with the testbench's order check
   * - play left valid after it was taken
     - ``tb_top:smoke``
     - ``a_hand_once``, ``a_hand_order`` and ``a_hand_kind`` one cycle after
       the first hand-off, about 95,000 cycles before the page census
       (``a_freed_once``) and long before the end-of-run checks
   * - zero job freed by its notice
     - ``tb_sched:ring_abort_carrier0``
     - ``a_no_loss`` in cycle 252,999, about 58,000 cycles before the
       testbench's hand-off deadline check fails
   * - zero job freed by its notice
     - ``tb_top:ring_abort``
     - ``a_no_loss`` in cycle 246,634, later ``a_hand_order`` and
       ``a_hand_time``, and the descriptor status checks only at the end of
       the run

Thirty of the one-line mutants of ``dv/mutants/mutants.tsv`` (M01 to M31,
M03 having left the table) are the downlink's, half in control logic. Each
names the test that must catch it or the unit whose equivalence check shows
it harmless, and a survivor's waiver is in ``dv/mutants/waived.txt``
(``make mutants``).

Cover points
------------

The bins of the test plan are covergroups and cover properties of the
top-level testbench, each sampled on the event it describes. Verilator counts
them with ``--coverage-user`` into the run's ``coverage.dat``, next to the
line and branch points. The runner keeps the data of passing runs only, so a
bin counts only when the simulation and its capture check both passed.

``make coverage`` merges the data of every passing run with
``verilator_coverage --write`` and reads the figures and bins from that
tool's own report. It fails when a run's data does not read, when a bin of
``dv/cover_points.txt`` is not in the merged data, when a covergroup bin is
missing from that list, and when a bin is not hit and not listed in
``dv/cover_unmet.txt`` with its reason. Bins that only the frame-long release
runs reach are marked ``release`` there. A bin can also name runs after it
(``testbench:run``), and each of them must reach it in its own data. The
receive block's PRACH flush bin names ``tb_rx_top:prach_relock`` this way,
and its stopped bin ``tb_rx_top:ring_stop``.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Covergroup or property
     - Sampled
     - Bins
   * - ``cg_symbol``
     - by the scoreboard, once it has compared a symbol's DAC samples
     - RB count 6, 15, 25, 50, 75, 100; CP type; W of 0, 8, 16, 32, 64; ramp
       ``cut`` (gate end inside the symbol) and ``gap`` (next symbol not
       sent); DwPTS length of a special subframe per CP type; zero symbol by
       cause (``missing``, ``invalid_desc``, ``grid_late``, ``bus_err``,
       ``late_sym``, ``ring_abort``)
   * - ``cg_cp_change``
     - with ``cg_symbol``, when the previous symbol of the carrier was sent
       with the other CP type and W > 0
     - ``normal_to_extended``, ``extended_to_normal``
   * - ``cg_frame``, ``cg_antenna_delay``
     - at every frame start of the run, with the bank then in force
     - FDD or TDD; CFR on or off; CP masks of two enabled carriers equal or
       different; antenna delay 0, 1 to 31, 32 to 62, 63
   * - ``cg_reconfig``
     - at a frame start whose bank differs from the previous frame's
     - RB count, window and NCO changed; an antenna delay grown or shrunk
   * - ``cg_descriptor``
     - when the status word written back for a descriptor has been checked
     - doorbell at the deadline, one cycle after it, or more than a frame
       before it; ``late_desc`` (status late for a symbol that went out as
       zeros)
   * - ``cg_cfr_skip``
     - when the event counters are read at the end of a run
     - skip counter non-zero (a peak found no free pulse generator)
   * - ``cg_relock``
     - when the ``relock`` test locks to its new pulse
     - offset from the old train 0 (``same_phase``), one cycle
       (``pulse_shifted``), any other (``new_phase``)
   * - ``cg_ring_abort``
     - at the abort write and after the restart in ``ring_abort``
     - ring 1 reads in flight in the abort cycle; symbols served after the
       restart
   * - ``cg_reads_open``, ``cg_read_latency``, ``cg_read_resp``,
       ``cg_write_resp``
     - on AXI4 handshakes in ``tba_bus_coverage``
     - reads in flight after an AR handshake (1, 2 to 7, 8); first-beat
       latency below 256 cycles, below 2 us (983 cycles), at least 2 us; read
       ID crossed with OKAY and SLVERR; write response OKAY and SLVERR
   * - ``r_grid_gap``, ``reset_mid_traffic``,
       ``reset_first_cycle_read``
     - cover properties in ``tba_bus_coverage``
     - RVALID low in the cycle after a grid beat that was not the last of its
       burst; reset entered with reads in flight; a register read offered in
       the first cycle after reset and answered

The plan has no bin for RREADY low while RVALID is high. The grid store takes
a beat in every cycle (Grid store, Writing a slot) and descriptor beats are
always taken, so RREADY never drops while a beat waits. The gap bin covers
the stall the block must ride through instead, an interconnect that pauses
R inside a burst.

``late_sym`` is not reached at the top level. A job is ready at the latest at
its grid deadline, and the IFFT starts the eight jobs of one T by about
T - 9,216, well before the start deadline of T - 4,384, so no stimulus within
the specification makes a symbol late. ``dv/cover_unmet.txt`` gives the
numbers. The late path runs in the unit runs ``tb_cpw:late_s1`` and
``tb_cpw:late_s2``.

A late descriptor zeroes its symbol as a missing one, so ``late_desc`` is the
zero symbol whose own descriptor then got status late. ``bus_err`` and
``grid_late`` zero one antenna of the symbol.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Target
     - Measured by
     - Make target
   * - accuracy, at least 60 dB
     - ``check_accuracy.py`` on captures with random QPSK, 16QAM and 64QAM
       grids, 100 RBs on both carriers, both CP types, CFR bypassed
     - ``make test``
   * - timing, zero error over 20 frames
     - the stream checker on every sample of every symbol of every stream,
       at full load (FDD) and in a TDD pattern with AXI latency up to 2 us,
       with the scoreboard and the event counters
     - ``make test`` for the short runs, ``make timing20`` for the 20-frame
       runs before a release
   * - storage, at most 1.1 Mbit
     - memory bits plus flip-flops of the synthesized design
     - ``make synth``
   * - CFR, PAPR at most 8.5 dB and added EVM at most 5 %
     - ``check_cfr.py`` with the threshold 8 dB over the RMS
     - ``make test``
   * - coverage, 90 % of lines and branches
     - Verilator line and branch coverage of the RTL over the unit and
       top-level runs, for each block and for both merged, and the cover
       points above
     - ``make coverage``

No figure is quoted here. Measured results go in the README and the known
issues list, each with the run that produced it.

.. include:: verification_env.rst
