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
  not end where this one starts.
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
     - at least 60 dB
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
                rounding bound, back-to-back jobs, saturation counter
tba_sched       earliest-deadline order, ties by stream, zero jobs at the grid
                and start deadlines, page allocation under offset carriers
                (pool high-water mark), flush
tba_dma         ring order, tail capture at the descriptor deadline, invalid
                descriptors, burst rules, eight reads in flight, status
                writes, abort, random latency and back-pressure
tba_grid        compression rounding and saturation (32703, 32704, 32767,
                -32768), bin mapping, slot release after a dropped fetch
tba_timer       symbol records, TDD and DwPTS cut, commit cut-off, pulse
                errors, relock
tba_cpw         CP, window overlap across CP changes, ramp-down, window table
                change at the frame marker
tba_mix         NCO phase, gain, gate, carrier sum saturation, delay change
==============  ==============================================================

Top level
~~~~~~~~~

Top-level tests run the whole block with the DDR model (random latency up to
2 us and random back-pressure), the frame pulse model and the DAC monitor.
The scoreboard compares the symbol list and the counters with the
SystemVerilog model during the run. Afterwards the run writes a capture and
the runner calls ``check_accuracy.py`` (CFR bypassed) or ``check_cfr.py``
(CFR on) on it. A run passes only if the simulation and the check both pass.

Runs of about one million cycles cover two or three subframes after a quick
lock (ADVANCE near its maximum). The 20-frame timing run is a target of its
own, run before a release.

==================  =========================================  ==================
Test                Stimulus                                   Capture check
==================  =========================================  ==================
``smoke``           one carrier, 100 RBs, FDD                  none
``full_accuracy``   both carriers, 100 RBs, one extended-CP    accuracy
                    subframe per carrier, W = 32 on carrier 1
``rand_timing``     random RB counts, CP masks, NCO, gains,    accuracy
                    TDD pattern, DwPTS and antenna delays
``cfr_papr``        both carriers, CFR on at 8 dB              PAPR and EVM
``reset_relock``    reset with reads in flight, new lock       accuracy
``late_desc``       descriptors made visible at their          none
                    deadline and one cycle after
``cp_ext_win``      normal and extended CP meeting with        accuracy
                    W = 64
``dwpts_guard``     TDD with special subframe 0, W = 64,       PAPR, EVM, zeros
                    CFR on
``reconfig_6_100``  carrier 0 from 6 to 100 RBs at a frame     accuracy
                    boundary while carrier 1 runs, DwPTS
                    24144 Ts
``crand_s1`` to     constrained-random banks for two frames    accuracy
``crand_s8``        (RB counts, carriers up to the band
                    edges and at the closest spacing, CP per
                    subframe and carrier, FDD and TDD with
                    special subframes 0 to 3, W, delays,
                    gains), the second committed while
                    traffic runs, doorbells before, at and
                    after their deadlines, random DDR
                    latency and back-pressure
==================  =========================================  ==================

The accuracy target names 16QAM and 64QAM grids as well as QPSK. A run for
each modulation order is part of this plan.

Coverage
~~~~~~~~

Line and branch coverage comes from Verilator running the same testbenches,
with a target of 90 % and a written reason for every exclusion. The cover
points below are merged from the ``COVER`` lines of all passing runs.

Formal and mutants
~~~~~~~~~~~~~~~~~~

SymbiYosys proves at small sizes that the page allocator never gives a page
twice, frees none twice and loses none, and that every job starts or turns
zero within a bound after its grid deadline. Each property also runs as
concurrent SVA in simulation. Thirty one-line mutants, half in control logic,
are kept in one table with the test that kills each.

Cover points
------------

Each run prints the bins it hit as ``COVER point bin`` lines. The testbench
prints the points it owns, and the capture checks print the ones they can see
in a capture (marked "check" below). A bin counts only in a run that passed,
that is when the simulation and its capture check both passed. The bins are
listed one a line in ``dv/cover_points.txt``, and the table uses the same
names.

The testbench prints a bin when it saw the event happen, not when a test asked
for it. A read error counts once the DDR model returned SLVERR on a beat the
block took, the 2 us latency once a first beat came 983 or more cycles after
its AR handshake, a reset or abort with reads in flight once such a burst was
open in that cycle, and the skip counter once it read non-zero.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Point
     - Bins
     - Printed by
   * - ``rb_count``
     - ``6``, ``15``, ``25``, ``50``, ``75``, ``100``
     - check, testbench
   * - ``cp_type``
     - ``normal``, ``extended``, ``carriers_differ`` (the two CP masks
       differ)
     - check, testbench
   * - ``cp_change``
     - ``windowed`` (normal and extended CP meet with W > 0),
       ``normal_to_extended``, ``extended_to_normal``
     - check (windowed), testbench
   * - ``tdd``
     - ``fdd``, ``dwpts_6592``, ``dwpts_19760``, ``dwpts_21952``,
       ``dwpts_24144``, ``dwpts_ext_7680``, ``dwpts_ext_20480``,
       ``dwpts_ext_23040``, ``dwpts_ext_25600``
     - check, testbench
   * - ``window_length``
     - ``0``, ``8``, ``16``, ``32``, ``64``
     - check, testbench
   * - ``ramp``
     - ``cut`` (gate end inside a symbol), ``gap`` (before a symbol that is
       not sent)
     - check, testbench
   * - ``zero_symbol``
     - ``any``, and per cause ``missing``, ``late_desc``, ``invalid_desc``,
       ``grid_late``, ``bus_err``, ``late_sym``, ``ring_abort``
     - check (any), testbench
   * - ``reconfig``
     - ``bank``, ``rb_count``, ``window_length``, ``nco``
     - check, testbench
   * - ``antenna_delay``
     - ``0``, ``1_31``, ``32_62``, ``63``, ``grow``, ``shrink``
     - check, testbench
   * - ``cfr``
     - ``off``, ``on``, ``generator_exhausted`` (skip counter non-zero)
     - check (off, on), testbench
   * - ``descriptor``
     - ``at_deadline``, ``one_cycle_late`` (doorbell against the deadline),
       ``frame_early`` (served, doorbell more than a frame before the
       deadline)
     - testbench
   * - ``axi``
     - ``latency_2us``, ``r_backpressure`` (RVALID high with RREADY low),
       ``eight_reads_in_flight``, ``err_grid``, ``err_desc``,
       ``err_status``
     - testbench
   * - ``reset``
     - ``mid_traffic`` (reads in flight), ``first_cycle`` (``REG_ID`` read
       offered in the first cycle after reset)
     - testbench
   * - ``relock``
     - new lock pulse on the old train (``same_phase``), one cycle off it
       (``pulse_shifted``), elsewhere (``new_phase``)
     - testbench
   * - ``ring_abort``
     - ``reads_in_flight`` (reads of that ring open in the abort cycle),
       ``restart``
     - testbench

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
     - the scoreboard (first sample of every symbol at its programmed cycle)
       at full load with AXI latency up to 2 us, and the symbol-list check of
       the capture scripts
     - ``make test`` for the short runs, the 20-frame target before a release
   * - storage, at most 1.1 Mbit
     - memory bits plus flip-flops of the synthesized design
     - ``make synth``
   * - CFR, PAPR at most 8.5 dB and added EVM at most 5 %
     - ``check_cfr.py`` with the threshold 8 dB over the RMS
     - ``make test``
   * - coverage, 90 % of lines and branches
     - Verilator line and branch coverage, and the cover points above
     - ``make coverage``

No figure is quoted here. Measured results go in the README and the known
issues list, each with the run that produced it.

.. include:: verification_env.rst
