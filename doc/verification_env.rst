Top-level testbench
-------------------

The top-level testbench (``dv/top/tb_top.sv``) drives the whole block through
its ports with plain SystemVerilog classes in ``tba_env_pkg``. Every
component runs its own task and meets the others through the cycle counter of
the control interface, which counts clock periods. Inputs are driven on the
falling edge and outputs are sampled on the rising edge, so a value driven
while the counter reads n is seen by the design in cycle n, and a value sampled
at the edge that ends cycle n is the design's output in cycle n. Every cycle
below is counted this way, and the capture files count from the cycle of the
locking pulse.

The same testbench compiles in the simulator and in Verilator 5.052. Bulk data
(grids, RB ranges, bus handshakes) comes from ``$urandom``. Only the classes of
the constrained-random test call ``randomize()``, once per run or per frame
bank and never per sample, on scalars and fixed-size arrays. Verilator manages
about 100 calls a second and mishandles constraints on array sizes, so the
classes fill arrays in ``post_randomize``. Its solver also refuses a constraint
that indexes a two-dimensional array with random indices, and fails about one
draw in ten when two fields that carry ``dist`` are related by a further
constraint, so such tables are passed as packed masks and such pairs are
drawn as one field and a share of its range.

Components
~~~~~~~~~~

===================  ===========================================================
Class                Role
===================  ===========================================================
``tba_ddr_model``    AXI4 slave on a sparse memory of 128-bit words
``tba_axil_driver``  AXI4-Lite master, one access at a time
``tba_pulse_model``  frame pulse every 4,915,200 cycles, with shift, drop and
                     extra pulses
``tba_sw_model``     register programming, descriptor rings, grids and doorbells
``tba_dac_monitor``  every cycle with ``o_dac_valid`` high, with its four samples
``tba_ref_model``    frame structure, deadlines, descriptor matching, expected
                     counters and status words, decoded grids
``tba_scoreboard``   DAC samples against the reference model
``tba_capture``      capture files for the Python model
``tba_rand_cfg``     a frame bank with random fields and constraints, below
``tba_stim``         rings, RB ranges, commit time and timed doorbells of a
                     random run
``tba_ddr_knobs``    read latency and back-pressure of the DDR model for a run
``tba_test_base``    what the test classes share: the ``+cycles`` override,
                     posting on both rings and thresholds above the RMS
``tba_tests``        the test programs selected by ``+test=NAME``
``tba_table_tests``  the table switch tests and the stream check run
``tba_tests_rand``   the constrained-random test programs
``tba_limit_tests``  the quick relock and full-scale window table tests
``tba_stress_plan``  relocks, pulses, aborts and table writes of the stress
                     test, which ``tba_stress_tests`` runs
===================  ===========================================================

DDR model
~~~~~~~~~

Each read burst gets a latency drawn uniformly from 20 to 983 cycles (2 us)
from its AR handshake. Bursts of one ID return in order, so a burst never
starts before the one ahead of it on its ID, and bursts of different IDs
interleave only between bursts. ARREADY, AWREADY and WREADY are each high in
70 % of the cycles, and RVALID and BVALID drop in 15 % and 30 % of the cycles
they could be high. A word address can be marked to answer SLVERR on reads or
writes, or to hold back the burst that contains it until a given cycle (a
latency spike, which also holds every later burst of that ID). A test can fix
the latency and turn the back-pressure off, and can record the cycle of every
read beat. It can also send a share of the bursts at a fixed spike latency
instead of the uniform draw, and set the range of the write response wait
(2 to 40 cycles by default). A reset drops every queued transaction.

A test can keep every read burst with its AR and last-beat cycles, to count
the bursts of an address range open in a given cycle.

The model flags these as errors:

- a burst that is not INCR of 16-byte beats, is longer than 64 beats or
  crosses a 4 KiB boundary,
- more than eight reads, seven grid reads or two writes in flight,
- ARCACHE or AWCACHE other than 0011, or a non-zero ARPROT or AWPROT,
- a descriptor read (ID 1) other than four beats at a 64-byte boundary,
- a write other than one beat with ID 2 to byte 48 of a descriptor with
  WSTRB ``0x000F``,
- AR or AW that changes or drops before its handshake,
- a read of an address software never wrote,
- a valid or ready of the master high in reset after its first cycle.

Software model
~~~~~~~~~~~~~~

The software model writes the whole frame bank, requests a commit and enables
the rings before the lock. It then posts a descriptor for every transmitted
symbol of the run in time order. Each ring entry owns four grid buffers of
16 KiB, and a grid starts at a random 16-byte offset inside its buffer so that
bursts meet 4 KiB boundaries. Grid values are QPSK, 16QAM or 64QAM points
with an RMS of 4,096 (0.5 in s2.13). Software keeps one entry free, polls
``RING_HEAD`` while the ring is full, and reuses an entry and its grid buffers
only after the head has passed it. The cycle in which each doorbell write took
effect is the cycle its BVALID rose, and that cycle is the descriptor's
visibility time for the model.

A test can also ring a doorbell in a chosen cycle (``post_at``). Software
places the descriptor without a doorbell, rewrites the tail it last rang a few
hundred cycles before the cycle to measure the write latency, keeps the bus
from then on and rings so that the doorbell takes effect exactly in the cycle.

Reference model
~~~~~~~~~~~~~~~

The model lists every symbol of both carriers from the frame bank: its tag,
CP length, start ``p + 4,915,200 (f + 1) - ADVANCE + 16 t`` at the DAC port
with antenna delay 0, gate length and last-transmitted flag. The descriptor
deadline of a symbol is its start minus ``L_OUT``, ``GRID_LEAD`` and
``DESC_LEAD``.

Descriptors are matched to symbols in ring order, one carrier at a time,
with the consumption rules of the DMA section. The captured tail of a symbol
holds every descriptor whose doorbell took effect in or before the deadline
cycle, and L is the tag of the last symbol that got a result.

- No descriptor left before the captured tail: the symbol is missing.
- A descriptor read that answered SLVERR: status bus error, antennas 0xF.
- Symbol index or subframe out of range: status invalid.
- A tag not after L: status late.
- A tag before the symbol's: status invalid after the first result, late
  before it.
- The symbol's own tag: it serves the symbol, or gets status invalid (RB count
  0, RB range beyond the carrier, CP type wrong) and the symbol is zero.
- A tag after the symbol's: the symbol is missing.

A missing or invalid symbol is zero on all four antennas. A grid read that
answered SLVERR zeroes its antenna, counts one bus error, and turns the status
into bus error with that antenna's bit set. A status write that answered
SLVERR counts one bus error and leaves the status word unwritten.

The decoded grid of a served symbol follows the compression rule of the
interface specification for each RB, with zeros outside the descriptor's RB
range.

A grid that the test holds back past its grid deadline zeroes its antenna,
counts one grid late and gives the status grid late with that antenna's bit,
unless the same grid also had a read error.

After a ring abort in update cycle u the model sorts the carrier's symbols by
their output-time start T and descriptor deadline DL:

- T before u + START_LEAD - 200: the IFFT job has started, so the symbol is
  served as usual.
- T up to u + LOOKAHEAD + 200: its record came before the abort and its job
  may or may not have started. The symbol is unsettled and only its gate is
  checked. Its descriptor must read done or aborted.
- DL before the cycle the ring was enabled again: zero on all antennas with no
  event. Its descriptor must read aborted or never written.
- Later symbols are matched against the descriptors posted after the restart,
  with no last tag, as the DMA section states.

The model assumes that the ring stays idle for longer than LOOKAHEAD and that
no descriptor deadline falls within 1,000 cycles of the restart. The
``ring_abort`` test keeps to both.

Checks
~~~~~~

The scoreboard works on the samples the monitor captured.

- ``o_dac_valid`` lies on the 4-cycle grid of the first frame start, is never
  high before the lock or in reset after its first cycle, and has no gap.
- Every sample of an antenna where no carrier's gate is open is exactly zero.
  A gate is open from a symbol's start at that antenna for 16 ``gate_len``
  cycles.
- With W = 0, a non-zero symbol that follows a closed gate has a non-zero
  first sample at its start cycle, and one that ends before a closed gate has
  a non-zero last sample.
- Every symbol with a non-zero grid has a non-zero sample inside its gate.
- No sample carries an unknown bit, and ``o_dac_valid`` is never unknown out
  of reset. The DDR model also refuses unknown valids, readies and AR or W
  payloads.
- With CFR bypassed, a zero symbol (or one with an all-zero grid) is exactly
  zero from 32 + W samples (30.72 Msps) after its start to 32 samples before
  its gate end, where the other carrier has no gate open there.
- A carrier whose gain on an antenna is zero adds exact zeros there, so its
  gates are left out on that antenna. Tests use it to show one carrier alone
  on an antenna. No earlier test sets a gain to zero.

A long run cannot keep its samples. ``tba_env.check_on_the_fly`` checks the
samples in windows of one million cycles while the run goes on. The windows
overlap by 50,000 cycles, more than the longest symbol plus the largest
antenna delay, so every symbol lies wholly inside one window. After each
window the monitor drops the samples and the descriptors drop the grids that
no later window needs, and the run writes no capture.

``tba_env.stream_check(end_cycle)`` does the same from the locking pulse to
``end_cycle`` and also hands every window to the double-precision model,
which checks each sample and each symbol (the long runs section of the
verification notes). A second argument sets the piece length, one million
cycles by default. It writes the pieces into the ``stream`` folder of the
folder given by ``+capture_dir``, which the runner sets, and keeps the
grids of the symbols that start up to 100,000 cycles before a window for the
window overlap. A test calls it in place of ``check_on_the_fly``, and its
run list line names the checker with ``@stream=dv/model/check_stream.py``.

After the run the test reads the event counters and compares missing, late
and invalid descriptor, grid late, bus error, late symbol and pulse error
with the model (the tests that move a pulse add the pulse errors they cause). It compares the status word of every descriptor whose grid
deadline, or for a late descriptor whose visibility, lies at least 4,000 or
20,000 cycles before the end. ``REG_ID`` must read the block identifier when
the read is offered in the first cycle after every reset, and ``REG_STATUS`` must show the block
locked with no commit pending at the end. The AXI4-Lite driver checks that
BVALID rises in the cycle after the later of the AW and W handshakes, and
RVALID three cycles after the AR handshake.

Valids and readies of both buses and ``o_dac_valid`` must be low in every
reset cycle after the first. The top-level reset rule asks for low outputs in
the first reset cycle too, while the DMA section lets its registered outputs
fall at the first reset edge, so ``+strict_reset`` checks the first cycle as
well.

Sample values are left to the double-precision model, which reads the
capture described in the verification notes.

Constrained-random stimulus
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tba_rand_cfg`` extends ``tba_cfg``, whose register fields are ``rand`` and
carry the register ranges of the specification as constraints. The subclass
adds the fields it draws from and narrows the distributions. Both carriers are
enabled and CFR is bypassed, because the accuracy check needs it. The IFFT
shift follows the RB count by the table of the interface specification, and
the window table is the raised cosine or the linear ramp of W taps.

===========  ================================  ==========================================================
Group        Fields                            Values (weights in parentheses)
===========  ================================  ==========================================================
timer        ``desc_lead``, ``sfn_init``       DESC_LEAD 16,384 (1) or up to 32,768 (1); SFN 0 (1),
                                               1,023 (1) or any other (2)
carriers     ``n_rb``, ``nco_offset``,         six RB counts alike; placement free (3), closest
             ``placement``, ``edge_car``,      spacing (2), one carrier at a band edge (2), both at
             ``edge_high``                     opposite edges (1), closest spacing with one at an edge (2)
gains        ``gain``                          0x4000 to 0x8000, each end in one draw of five
CP           ``cp_mode``, ``cp_mask``          per carrier all normal (1), all extended (1) or mixed (3)
TDD          ``tdd_mode``, ``tdd_free``,       FDD (2), uplink-downlink configurations 0 to 6 (5 in all),
             ``special_config``,               free pattern with subframe 0 D or S (2); special
             ``dwpts_norm``, ``dwpts_ext``     configurations 0 to 3 alike with their DwPTS for both CP
window       ``win_len``, ``win_linear``       W = 0 (2), 64 (1), 1 to 63 (2), either table shape
delays       ``ant_delay``                     0 (1), 63 (1), 1 to 62 (3)
keep         ``keep_*``                        second bank only: each group is taken over unchanged
                                               from the first bank in half the draws
===========  ================================  ==========================================================

A carrier of N RBs occupies N x 180 kHz around its offset, as the CFR section
takes B. Both half-band filters pass 0 to 9 MHz, which holds the 18 MHz of 100
RBs, so the interpolators do not limit the placement and the 122.88 Msps band
does. Half an RB (90 kHz) is exactly 3 x 2^20 NCO steps, so the offsets F
(signed, ``nco`` = F modulo 2^32) obey

- abs(F_c) <= 2^31 - 3 x 2^20 N_c, equality being a band edge,
- abs(F_0 - F_1) >= 3 x 2^20 (N_0 + N_1), equality being the closest legal
  spacing.

The placement field carries its own weights, so the edges and the closest
spacing come up in most runs rather than almost never. Gains stay at or above
0x4000 (-6 dB). The output rounding adds a fixed noise in LSBs, so much lower
gains would fall short of the 60 dB accuracy target without any fault in the
design.

``tba_stim`` draws the rest of a run:

- a ring size of 4 to 64 entries (64 in half the draws), the same for both
  carriers,
- whole or random RB ranges for the descriptors, alike,
- the cycle, 20,000 to 4,700,000 cycles after the first frame start, at which
  the second bank is written and committed (a third of the draws in the first
  100,000), which leaves about 149,000 cycles before the record-time boundary
  of the second frame,
- up to three timed doorbells in different subframes of the first frame that
  send. Each names a carrier, a transmitted symbol of that subframe (a pick
  modulo their count) and an offset from the descriptor deadline: 0 (3),
  +1 to +3 (2), +4 to +8,000 (1), -3 to -1 (2) or -8,000 to -4 (1). A
  descriptor whose doorbell comes after the deadline leaves its symbol missing
  and is consumed late at the next symbol.

``tba_ddr_knobs`` sets the DDR model for the run:

- read latency uniform from min to max, 20 <= min <= max <= 983 cycles (max
  983 in half the draws, min 20 in two thirds),
- 1 to 10 % of the bursts at 983 cycles instead, in a third of the runs,
- ARREADY, AWREADY, WREADY and BVALID high in 30 to 100 % of the cycles
  (100 in a quarter of the runs),
- RVALID gaps in 0 to 40 % of the cycles (none in a quarter of the runs),
- write responses 2 cycles up to 2 to 200 cycles after the last W beat.

The latency stays within the specified 2 us, and the back-pressure within the
7,680 cycles of stall that the default DESC_LEAD leaves, so no grid is late by
the DDR model's doing and the model can still predict every symbol.

Every drawn bank passes ``tba_tests_rand.sample_cfg`` once before the run uses
it. It prints the bank in the log, one line per group, and checks every group
again from the drawn values with one immediate assertion per constraint group
(``a_rb``, ``a_band``, ``a_spacing``, ``a_closest``, ``a_edge``, ``a_cp``,
``a_tdd``, ``a_special``, ``a_window``, ``a_delay``, ``a_gain``, ``a_keep``
and others), so a constraint that a solver drops or misreads fails the run.
Coverage code can sample the bank at the same point. The DDR knobs and the
stimulus are printed and checked the same way. After the run ``a_doorbell``
checks that every timed doorbell took effect in its drawn cycle, and
``a_outcome`` that the model served its symbol (offset 0 or less) or counted
it missing with the descriptor late (offset above 0).

Tests
~~~~~

Runs are listed in ``dv/top/tb_top.tests``, one a line as
``name seed +plusargs @post=SCRIPT @stream=SCRIPT``. The runner calls the
``@post`` script on the run folder after a passing simulation, and starts the
``@stream`` script on it before the simulation, then waits for its verdict.
A run passes only if the simulation and every script named pass.

ADVANCE is at ADVANCE_MAX, so the first frame starts LOOKAHEAD + L_OUT + TIMER_LEAD cycles after the lock, and
the lock comes 400 cycles after programming ends. Unless a test says
otherwise, both carriers have 100 RBs, FDD, normal CP, W = 0, CFR bypassed,
antenna delays 0 and a ring of 64 entries, and the descriptors cover the
whole RB range.

===================  =========================================================
Test                 Stimulus
===================  =========================================================
``smoke``            carrier 0 only; antenna 1 shares the grid of antenna 0,
                     antenna 2 has an all-zero grid; a stray frame pulse;
                     accuracy check, in which antenna 2 must be exactly zero
``full``             random QPSK, 16QAM and 64QAM grids, an extended-CP
                     subframe on each carrier, W = 0 and 32, accuracy check
``rand``             random RB counts with the specified shift schedule,
                     random RB ranges, NCO offsets, gains, antenna delays and
                     CP mask, subframes 0 and 1 special with a random DwPTS
                     configuration, rings of 8 entries, accuracy check
``odd_rb``           75 and 15 RBs, every RB range ending at RB N / 2, which
                     spans DC, accuracy check
``cfr``              NCO offsets, W = 16, both CFR stages at 8 dB above the
                     expected RMS, PAPR and EVM check
``reset``            block reset with reads in flight, new settings, rings and
                     buffers, lock at a new pulse, accuracy check of the second
                     lock
``late_desc``        one doorbell one cycle after its symbol's deadline and one
                     exactly at its deadline, a descriptor with no RB (invalid,
                     its symbol zero), interrupt status and ``o_irq``
``cp_ext_win``       an extended-CP subframe after a normal-CP one, W = 64 on
                     both carriers, accuracy check
``dwpts``            TDD with special subframe configuration 0, W = 64 on
                     carrier 0, CFR on, exact zeros in the guard period
``reconfig``         carrier 0 from 6 to 100 RBs at the first frame boundary
                     while carrier 1 runs, the next pulse one cycle late
                     (two pulse errors), accuracy check over both frames
``bus_err``          SLVERR on a grid beat, a descriptor read and a status
                     write, accuracy check
``relock``           ``CTRL.RELOCK`` in mid-traffic, rings enabled again once
                     the flush is over, new settings, lock at a new pulse,
                     silence between the locks, accuracy check
                     (``+relock_offset=N`` locks again to the old train moved
                     by N cycles, at its first pulse at least 30,000 cycles
                     after the relock)
``ring_abort``       carrier 1's ring aborted with reads in flight, idle
                     state, ``RING1_IDLE`` and ``o_irq``, ring 0 still running,
                     restart 100,000 cycles later, antenna 1 showing carrier 1
                     alone, accuracy check from the end of the unsettled
                     symbols
``grid_late``        the last burst of one grid (carrier 1, antenna 3) held
                     300 cycles past its grid deadline, antenna 3 showing
                     carrier 1 alone, exact zeros in the symbol, grid-late
                     counter and status, accuracy check
``win_change``       carrier 0 from W = 0 to 64 and to a new NCO frequency,
                     and carrier 1 from one 32-tap table to another, at the
                     first frame boundary,
                     subframes 9 and 0 sent and the rest uplink, accuracy check
                     across the boundary
``delay_change``     antenna delays 0, 8, 63, 20 changed to 8, 0, 10, 20 at the
                     same boundary, accuracy check
``meters``           two special subframes with delays 0, 5, 0, 33: power
                     windows of 2^10 samples read while symbols play, peak, clip
                     count and the DAC saturation counter read in the guard
                     periods, peak and clip cleared on two antennas each,
                     accuracy check
``desc_lead_min``    DESC_LEAD 8,704, every read at 983 cycles with no DDR
                     stall, carrier 1's doorbell in its deadline cycle and
                     carrier 0's a few cycles before, no grid late, accuracy
                     check
``frames20``         +frames=N frames (20 by default) of a TDD pattern with
                     DwPTS changes, checked in pieces, below
``full_load``        +frames=N frames (20 by default) of FDD with all eight
                     streams sending every symbol, below
``stream_smoke``     both carriers at full load, W = 32 on carrier 1, delays
                     0, 63, 17 and 40, 2.3 million cycles checked in pieces by
                     the stream checker
``win_table``        subframes 9 and 0 sent and the rest uplink, both carriers
                     change window table and W at the first frame boundary
                     (carrier 0 from a 32-tap raised cosine to a 64-tap linear
                     ramp, carrier 1 from a 64-tap linear ramp to a 16-tap
                     raised cosine), accuracy check
``cfr_switch``       the same frames with CFR on, thresholds about 7 dB above
                     the RMS (stage 1 above stage 0, so it sees few peaks),
                     delays 0, 63, 0 and 63, thresholds, pulse and length (63
                     to 31 taps) changed at the first frame boundary, checked
                     sample by sample against the peak-cancellation model
``cfr_switch_s1``    the same frames with stage 0 bypassed, so stage 1 sees
                     the mixer output, delays 0, 63, 17 and 40, stage 1
                     threshold from 6,400 to 4,400 (about 2.0 and 1.4 times
                     the RMS) and pulse from 47 to 21 taps at the first frame
                     boundary, stage 0 threshold changed as well, checked
                     sample by sample against the peak-cancellation model
``crand``            a random bank for each of the first two frames, the
                     second written and committed while the first plays,
                     random rings, RB ranges, timed doorbells and DDR knobs,
                     run to the end of subframe 0 of the second frame plus
                     60,000 cycles, accuracy check (runs ``crand_s1`` to
                     ``crand_s8``)
``win_table_full``   ``win_table`` with one tone per symbol at 0.79 of full
                     scale (15 RBs, IFFT unshifted), carrier 0 from 32 to 64
                     raised-cosine taps, carrier 1 from 64 to 24, delays 0, 5,
                     0 and 63, no saturation event, accuracy check
``relock_quick``     three symbols of special subframe 0 on both carriers,
                     CFR at 6 dB above the RMS, delays 0, 63, 17 and 40, DDR
                     latency 20 to 200 cycles, relock in the middle of the
                     third symbol, a pulse 600 cycles later that must be
                     ignored, a new pulse two cycles after ``STATUS`` shows the
                     flush over, then FDD with new tables and ADVANCE_MAX -
                     150,000, checked with ``check_cfr_exact.py``
                     (``+bypass``: CFR bypassed, accuracy check;
                     ``+advance_max``: ADVANCE_MAX, first commit 16 cycles
                     after the lock)
``stress``           three to five locks with random banks, relocks, pulses,
                     ring aborts and table writes, below (runs ``stress_s1``
                     to ``stress_s4``, ``+cfr``: CFR on in the last lock,
                     checked with ``check_cfr_exact.py``)
``frame_changes``    subframes 0, 1 and 9 of frame 0 and 0 of frame 1 sent, one
                     commit with the changes of ``reconfig_6_100``,
                     ``win_change``, ``delay_change``, ``win_table`` and
                     ``win_table_full`` on streams and antennas where they do
                     not hide each other, only the changed registers and table
                     words written, CFR settings changed while bypassed, one
                     missing and one bad pulse, no saturation event, accuracy
                     check
``cfr_switch_both``  the frames of ``cfr_switch`` with both stages on, stage 0
                     at about 1.6 times the RMS and stage 1 below it, both
                     thresholds and the pulse (47 to 21 taps) changed at the
                     first frame boundary, delays 0, 63, 17 and 40, DDR latency
                     600 to 983 cycles, checked sample by sample with every
                     stage that takes peaks of its own showing the switch
``regmap``           the register tables while unlocked: reset value of every
                     register and table word, writable and reserved bits,
                     byte strobes, ADVANCE above ADVANCE_MAX, SLVERR on
                     read-only and unmapped addresses with nothing changed,
                     counter and meter clears, CTRL commands and a relock
                     while unlocked, random ``AWPROT`` and ``ARPROT``
``regmap_commit``    no carrier enabled, so every port sample is zero and a
                     clip level of 0 counts each one: CLIP_LEVEL 0 held in
                     the shadow through a lock without a request and through
                     a pending one, ADVANCE and SFN_INIT written while locked
                     and taken at the next lock, the commit edge read in the
                     commit cycle and the cycle after it in four relocked
                     locks, clip counts from the DAC frame marker on, clears
                     under strobes, and after resets the request and a shadow
                     write on each side of the cut-off, a request set
                     again in the cycle after the commit, and table writes
                     with their handshakes in k - 1, k, k + 192 and k + 193
                     of the commit in cycle k, the held ones read during the
                     load, beside a write of a shadowed register in k
===================  =========================================================

Relock stress
~~~~~~~~~~~~~

``tba_stress_plan`` draws a run of three to five locks from the seed, within
a budget of about 800,000 cycles. Every lock but the last ends in a relock
at one of these points:

- in the first 200 cycles after the lock, that is during the table load of
  its first commit (16 cycles after the lock with ADVANCE at ADVANCE_MAX),
- from there up to the first frame start at the port,
- anywhere in one of symbols 0 to 3 of subframe 0 (output time),
- anywhere in subframe 0, in at most one lock of the run.

The next pulse comes in the first cycle the drain allows (relock + FLUSH_DRAIN
+ 2, after pulses in the two cycles before it), two cycles after ``STATUS``
shows the flush over, or 2 to 20,000 cycles after that. Up to two more
pulses fall inside the drain. Where the flush is still busy at
relock + FLUSH_DRAIN + 3, the earliest pulses were ignored and software
polls as well. Each lock takes a new ``tba_rand_cfg`` bank, written into
the shadow after the table load of the lock before (the bank is kept when
the relock comes too soon for that), with CFR on or bypassed. With CFR on,
every antenna takes each carrier at antenna 0's gain, so the thresholds
(6.5 and 6 dB above the RMS) mean the same on all of them. The last bank
sends the whole of subframe 0. The DDR knobs are those of ``crand``.

In every lock, the first two descriptors of each carrier are placed without
a doorbell. Two to four table writes follow in the first 180 cycles after
the lock, each rewriting one window or pulse tap with its own value and
each followed by a doorbell. A ring abort comes before the relock in half
the locks, and that ring is enabled again with the other one after the
relock. In the last lock of runs without ``+cfr``, a ring can be aborted
and restarted after LOOKAHEAD, under the assumptions of the ``ring_abort``
test.

The test checks:

- ``STATUS`` shows the flush busy and the block unlocked in every read up
  to relock + FLUSH_DRAIN + 1, a flush that is still busy 30,000 cycles
  after the relock fails the run, and ``TIME`` read after each lock gives
  the lock cycle,
- the scoreboard from each lock up to relock + L_OUT (where the first frame
  has started) and the port words of each lock: on the 4-cycle grid of its
  first frame start, without a gap, none in the lock cycle, and exact zero
  where no gate is open,
- no ``o_dac_valid`` from relock + L_OUT + 3 up to the next lock,
- the descriptor status words of each lock and the counters 0 to 6 after
  each flush against the model, aborted symbols being zero without an event,
- the whole last lock as ``finish`` does, with its capture checked by
  ``check_accuracy.py`` or ``check_cfr_exact.py``,
- BVALID of every write in the cycle after its last handshake, and for a
  table write held by a table load in the cycle after the load ends,
- at the end both rings running, the last symbol of each carrier served and
  the port still sending. The cycle watchdog catches a hang anywhere else.

The meter checks compute every expected value from the samples the monitor
saw. A register read takes its value in the cycle after its AR handshake, and
a sample counts in the meters from three cycles after it was on the port.
Power is the sum over the last window of 2^k samples, aligned to the
antenna's frame start at the port, whose last sample is in. Reads of power
keep 200 cycles away from window edges, and peak, clip and clears fall in
guard periods, so no sample meets a read or a clear in the same cycle.

Cover points
~~~~~~~~~~~~

The environment owns one ``tba_coverage`` object (``tba_coverage.sv``) with
the covergroups of the test plan. The scoreboard samples ``cg_symbol`` for
every symbol whose DAC samples it compared, with the symbol, its frame bank
and the cause the model gives a zero symbol. A process started with the
environment samples the frame bank at every frame start that the run passes
under the current lock, and ``cg_reconfig`` where the bank changes.
``check_status`` samples ``cg_descriptor`` for each status word it checked,
``finish`` the skip counter, and the ``relock`` and ``ring_abort`` tests
their own events. The coverage object and its process are created with the
random state put back afterwards, so a seed gives the same stimulus with or
without them.

``tba_bus_coverage``, instantiated in ``tb_top``, watches the AXI4 and
AXI4-Lite interfaces. It keeps the reads in flight and a queue of AR cycles
per ID, since bursts of one ID return in order, and samples its covergroups
on the handshakes. Its cover properties catch a pause of RVALID inside a
grid burst, a reset entered with reads in flight and the register read in the first cycle
after reset.

Timing over 20 frames
~~~~~~~~~~~~~~~~~~~~~

The timing target asks that every symbol reach the DAC port at its
programmed cycle with zero error over 20 frames at full load, while AXI reads
take up to 983 cycles (2 us). Two release runs measure it, and each is checked
while it runs.

``full_load`` is the full-load run. Its settings are:

- FDD, both carriers at 100 RBs with NCO offsets of -9.6 and +9.6 MHz,
- every carrier gain on every antenna drawn from 0x5000 to 0x8000, so all
  eight streams send every symbol,
- CFR bypassed,
- a raised-cosine window of random W from 1 to 64 on each carrier,
- random antenna delays from 0 to 63,
- random CP masks, drawn again for every frame and committed in the frame
  before, with subframes 0 and 1 of the first frame of opposite CP type on
  each carrier,
- the DDR model's random latency of 20 to 983 cycles and its back-pressure on
  ARREADY, AWREADY, WREADY, RVALID and BVALID.

Each descriptor is posted and its doorbell rung at a random time before its
deadline: a quarter of them 1,500 to 6,000 cycles before it and the rest up to
one million cycles before it, no earlier than the descriptor before them on
the ring. A doorbell after its deadline, a transmitted symbol without a
descriptor, or any non-zero missing, late, invalid descriptor, grid-late,
bus-error, late-symbol or pulse-error counter fails the run. The test prints
the symbols each stream sent and the least doorbell lead.

``frames20`` keeps the TDD pattern S, S, U, D, S, D, D, S, U, D, with
extended CP on carrier 0 in subframe 7 and on carrier 1 in subframes 0, 3 and
4, and W = 0. Antenna 0 carries carrier 0 alone and antenna 1 carrier 1 alone
(the other gain is zero, and the IFFT still runs all eight streams). Each
frame moves both DwPTS lengths 1,100 Ts further, so the gate end cuts a
different symbol in every frame. Its counters must end at zero as well.

Both runs are checked in pieces by ``tba_env.stream_check`` and the stream
checker described above, so every symbol of every stream is compared sample
by sample with the double-precision model under the per-symbol and
per-sample bounds. A symbol that starts one sample early or late, or one
repeated or stale sample, fails the run wherever it lies. The checker prints
the cycles run, the symbols checked per stream and the worst symbol per
antenna.

``full_load_short`` runs ``full_load`` for 700,000 cycles from the lock in CI
(634,000 cycles past the first frame start, 16 symbols on each of the eight
streams, with a change of CP type on each carrier). A run of at most two
million cycles keeps every sample and writes the capture, so the accuracy
check compares every sample of every stream with the double-precision model,
and one sample early, late, repeated or stale in any symbol fails it.

The two relock runs of the release list lock again to the old pulse train
(``relock_same_phase``) and to that train moved by one cycle
(``relock_one_off``). Their new lock comes one frame after the first, so each
run is about 5.3 million cycles, and the second lock is checked by the
accuracy check.

The release runs gave these figures in the team's simulator on the RTL of
commit 928d228 (``make timing20 NPROC=2``). Symbols are counted per stream,
that is per carrier on each of the four antennas, and the SNR is that of the
worst symbol over all four antennas. Every error counter ended at zero in
all four runs, and every descriptor status word matched the code it was
expected to hold.

=====================  ===========  ====================  ================
Run                    Cycles       Symbols per stream    Worst symbol
                       simulated    (carrier 0, 1)
=====================  ===========  ====================  ================
``full_load20``        98,411,019   2,607 and 2,603       68.70 dB
``frames20``           98,410,765   1,781 and 1,723       66.66 dB
``relock_same_phase``  5,315,870    10 and 10             70.19 dB
``relock_one_off``     5,315,891    10 and 10             69.99 dB
=====================  ===========  ====================  ================

These four runs stand in ``dv/top/tb_top.release`` with the other release
runs, in the same format as ``tb_top.tests``, so a landing does not run them.
``make timing20`` runs the four, ``NPROC`` at a time, and ``make regress``
runs them in both simulators. ``frames_short`` runs ``frames20`` for 1.2 million
cycles in CI, with the stream checker as well.

``+cycles=N`` changes the length of a run, counted from the locking pulse.
A few tests take a setting from the command line as well:

- ``rand`` takes ``+dwpts_config=K`` (0 to 3) instead of a random DwPTS
  configuration (``rand_timing_d`` uses 2 and ``rand_timing_e`` 1),
- ``dwpts`` takes ``+dwpts_norm=N``, and ``dwpts_cut`` sets 7,692 Ts, which
  ends the gate inside symbol 3 of each special subframe,
- ``cfr`` takes ``+cfr_below=N`` to set both thresholds N dB below the 8 dB
  one. ``cfr_exhaust`` runs at 3 dB above the RMS, where peaks outnumber the
  generators, and has no capture check because its EVM is far above the
  target.

The ``reconfig``, ``win_change``, ``delay_change``, ``win_table``,
``cfr_switch`` and ``crand`` runs need a frame boundary, which comes no
earlier than 4,981,277 cycles after the lock, so each simulates 5.2 to 5.6
million cycles (a ``crand`` run is 5,532,797 cycles from the lock). With
eight runs at a time on eight cores, such a run took 22 to 29 s in the
simulator and 61 to 74 s in Verilator with coverage, its capture check
included. The
landing list keeps three of them, each in Verilator alone (see Run lists in
the verification plan).
``win_table_full`` needs the same frame boundary and runs 5,183,731 cycles.
The quick relock runs take 455,291 (``+advance_max``) and 555,290 cycles,
and the stress runs 366,451 to 713,833 cycles. Measured the same way, each
took 5 to 7 s in the simulator and 6 to 11 s in Verilator.
