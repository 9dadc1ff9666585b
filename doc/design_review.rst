Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second reading of the plan
against the requirements added the rows S1 to S4. The later change that moved
the window and pulse tables out of the frame bank onto a one-tap-per-cycle
load was reviewed the same way from its specification alone, which gave the
rows T1 to T4. Row H1 is a hang that the top-level stress runs found after
those reviews. The receive block's plan was reviewed the same way against the
requirements and the downlink plan, which gave the rows X1 to X5. The fronthaul
build's plan was reviewed the same way against the requirements and the
downlink plan, which gave the rows F1 to F5. Each row gives the failing case, its severity, the fix now in
the design or the reason for none, and the test or run that covers it. A row
whose covering test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Block reset with eight grid bursts in flight. The DDR slave keeps the
       old beats, and after the restart they arrive on the single grid ID as
       new descriptor and grid data, so framing is lost and stale data is
       sent.
     - high
     - ``i_rst_n`` is ARESETn of both AXI interfaces. The interconnect and the
       DDR slave are reset with the block, and the testbench's DDR model drops
       its queue on reset.
     - top-level run ``tb_top:reset_relock`` (reset with at least three reads
       in flight, new rings and settings, relock, accuracy check afterwards)
   * - R2
     - Special subframe 0 with W = 0 and CFR on. Half-band ringing and a CFR
       pulse tail reach the guard period, and filter pre-ringing appears
       before the first symbol after a gap.
     - high
     - A gate bit per carrier travels with the samples. The mixer zeroes each
       carrier outside its gate before the sum, and the DAC unit forces exact
       zeros while no gate is open. TDD pattern and DwPTS are shared by both
       carriers.
     - top-level runs ``tb_top:dwpts_guard`` (special subframe configuration
       0, W = 64 on carrier 0 and 0 on carrier 1, CFR on, exact zeros in every
       sample outside the gates) and ``tb_top:dwpts_cut`` (the same with the
       gate ending inside a symbol), unit runs ``tb_cpw:cpmix_*`` (gates cut
       inside a symbol), ``tb_mix:mix_random`` (random gates per carrier
       before the sum) and ``tb_dac:dac_gaps`` (zeros at the port while no
       gate is open)
   * - R3
     - Both carriers at full load with early descriptors. The pool lets only
       three jobs of the next symbol start by T, so jobs with complete grids
       were still waiting at the grid deadline and became zero jobs.
     - high
     - The grid deadline tests grid completeness only. A complete job keeps
       its place while it waits for pages. A start deadline,
       T - START_LEAD, zeroes a job that can no longer finish and counts a
       late symbol.
     - unit runs ``tb_sched:early_grids_aligned`` and
       ``tb_sched:early_grids_stalls``, and the progress proof
       ``formal/progress.sby`` (``make formal``)
   * - R4
     - A grid is late with two bursts in flight. The job turns zero but its
       slot only freed on the IFFT read, so every later fetch of the stream
       waited forever.
     - high
     - A slot also frees when its job turns zero, once every beat still in
       flight for it has returned and been dropped. A flush frees all slots
       after the DMA drains.
     - unit runs ``tb_sched:grid_late_in_flight`` and ``tb_dma:gridlate_s1``
   * - R5
     - Frame f uses W = 32 and table A, frame f + 1 W = 64 and table B. The
       commit in record time made the last symbols of frame f use table B,
       IFFT jobs after the commit used new stage shifts, and a suffix buffer
       of only W samples brought back samples of an old frame when W grew.
     - medium
     - Records carry the stage shifts and window length. The CP unit
       switches its window table at its own frame marker. The suffix buffer
       always takes all 64 samples, and zeros for zero or untransmitted
       symbols.
     - unit run ``tb_cpw:frame`` (window table switch at the CP unit's own
       marker), top-level runs ``tb_top:reconfig_6_100`` (RB count and stage
       shifts changed at a frame boundary), ``tb_top:win_table`` (W from 32
       to 64 with a new table on carrier 0, from 64 to 16 on carrier 1) and
       ``tb_top:win_change`` (W from 0 to 64 on carrier 0, a new 32-tap
       table on carrier 1), each with the accuracy check across the boundary
   * - R6
     - An antenna delay change from 0 to 8 at a frame marker sends the last
       eight samples of the old frame twice, and 8 to 0 skips eight.
     - medium
     - A growing delay sends zeros for the gap and a shrinking one drops the
       skipped samples.
     - unit runs ``tb_mix:mix_delay`` and ``tb_mix:mix_delay_b`` (random
       delay changes over 60 frames, every value exact), top-level run
       ``tb_top:delay_change`` (delays 0, 8, 63, 20 changed to 8, 0, 10, 20
       at a frame boundary, accuracy check)
   * - R7
     - A record issued at record time T - LOOKAHEAD would be issued at output
       time T - 131,072, so the first symbols of a new frame were issued
       before the commit with the old RB count and CP.
     - medium
     - A symbol's record is issued when record time reaches its output start
       T. The commit happens before the first record of the new frame.
     - unit runs ``tb_timer:timer_commit_in`` and ``tb_timer:timer_commit_out``,
       top-level run ``tb_top:reconfig_6_100``
   * - R8
     - The 20-frame timing target is 98 million cycles, over half an hour of
       simulation, and a test that waits a frame before its first sample
       wastes 4.9 million cycles.
     - high
     - ADVANCE may start the first frame about 70,000 cycles after the lock.
       CI runs tests of about a million cycles. The 20-frame run is its own
       make target, run before release.
     - ``make timing20`` (``tb_top:full_load20`` and ``tb_top:frames20``,
       98 million cycles each) and the short CI runs
       ``tb_top:full_load_short`` and ``tb_top:frames_short``
   * - R9
     - The pool was sized from aligned carriers (80 pages) plus margin, but
       carriers offset by 5,100 to 11,300 cycles with grids at their
       deadlines need exactly 88.
     - medium
     - The real worst case is stated. The margin lies in the start deadline,
       because a job waiting for pages still starts far before
       T - START_LEAD.
     - unit runs ``tb_sched:offset5100_grid_at_deadline``,
       ``tb_sched:offset8000_grid_at_deadline`` and
       ``tb_sched:offset11300_grid_at_deadline`` (each reports the pool's
       high-water mark)
   * - R10
     - With one read ID a descriptor read queues behind up to 448 grid beats,
       so a short DESC_LEAD gives grid-late symbols when both carriers'
       deadlines meet.
     - medium
     - Descriptor reads use their own ID and a reserved read slot. The
       specification derives the smallest DESC_LEAD.
     - unit runs ``tb_dma:full_max`` (every read latency at 2 us, DESC_LEAD at
       the derived minimum of 8,704 cycles) and ``tb_dma:deadline`` (descriptor
       reads issued while seven grid reads are in flight), top-level run
       ``tb_top:desc_lead_min`` (DESC_LEAD 8,704, every read at 983 cycles,
       doorbells at their deadline, no grid late)
   * - R11
     - Strict deadline order for grid fetches made carrier 0's fetches wait
       for carrier 1's late descriptor.
     - medium
     - Grid fetches go in deadline order among the jobs whose descriptor is
       in and whose slot is free.
     - unit run ``tb_sched:descriptors_missing_carrier1``
   * - S1
     - A resource element of 32767 rounds to a mantissa of 256 at exponent 7,
       so the old rule picked exponent 8 and decoded 32768, which wraps to
       -32768 in s2.13. Inputs 32704 to 32767 entered the IFFT as -4.0.
     - high
     - The exponent is limited to 7 and the rounded mantissa saturates to
       [-256, 255], so 32767 decodes to 32640.
     - unit runs ``tb_grid:random_*`` (directed values 32703, 32704, 32767,
       -32768 and others, checked bit for bit against the rule)
   * - S2
     - Nothing said when software may reuse a descriptor or its grid buffers.
       If the head moves at prefetch, a refilled grid buffer is fetched with
       new data. If it moves before the status write lands, the old status
       overwrites a new descriptor in the same entry.
     - high
     - The head passes a descriptor only after all its grid reads have ended
       and its status write response has arrived. Software reuses an entry
       and its buffers only after the head has passed it.
     - unit runs ``tb_dma:reuse_s1`` and ``tb_dma:reuse_s2`` (rings of two and
       three entries, buffers overwritten as soon as the head passes them)
   * - S3
     - One DwPTS register cannot serve normal and extended CP. Special
       subframe configuration 0 has DwPTS 6592 Ts with normal CP and 7680 Ts
       with extended CP, so one carrier was cut inside a symbol or the other
       sent past its DwPTS.
     - medium
     - Two shadowed DwPTS registers, one per CP type. The timer picks one per
       record from the carrier's CP type in that subframe.
     - unit runs ``tb_timer:timer_tdd_ssf0`` to ``timer_tdd_ssf3`` (normal
       and extended CP in the special subframes, each with its own DwPTS)
       and ``tb_timer:timer_tdd_ext_odd`` (extended CP with a DwPTS that
       ends one Ts into a symbol), top-level runs ``tb_top:rand_timing_*``
       (random CP masks with special subframes 0 and 1)
   * - S4
     - A relock to a pulse shifted by one cycle conflicts with a DAC valid
       cadence that never stops. Either every later symbol misses its cycle
       or the transport sees a short interval with samples of the old phase
       in flight.
     - medium
     - A relock flushes and drains the pipeline, holds DAC valid low for at
       least four cycles, and restarts every slot counter in the phase of
       the new pulse.
     - top-level run ``tb_top:relock`` (new pulse at a random offset, no DAC
       valid between the flush and the new lock, accuracy check after it) and
       the release runs ``tb_top:relock_same_phase`` and
       ``tb_top:relock_one_off`` (``make timing20``, new lock to the old pulse
       train and to the train moved by one cycle)
   * - T1
     - Frame f has W = 32 with a 32-tap table, frame f + 1 has W = 64 with a
       64-tap table, and the first symbol of frame f + 1 overlaps the last of
       frame f. The falling window came from the old table read with the new
       W, so for j < 32 it read the old table's unused taps (0) and the old
       suffix was cut, and for j = 32 to 48 the weights summed to up to 1.54,
       so full-scale samples saturated.
     - medium
     - Both windows of a symbol come from its own table and W, so the
       overlap at a frame start is formed exactly as within a frame and a
       table with c[i] + c[W - 1 - i] = 1 keeps the weights summing to 1
       across any change of table or W. The last symbol of the old frame,
       ramp-down included, keeps the old table.
     - unit runs ``tb_cpw:switch_matched`` (32 to 64 taps and back with
       full-scale samples on both sides of every overlap, output equal to
       the input within 1 LSB, no saturation), ``tb_cpw:switch_w64``,
       ``tb_cpw:switch_w24`` and ``tb_cpw:frame``, top-level runs
       ``tb_top:win_table``, ``tb_top:win_change`` and
       ``tb_top:win_table_full`` (full-scale tones across a change of table
       and W, no saturation event), and the model self-tests
       ``test_window_table_switch_uses_own_table`` and
       ``test_window_table_switch_linear_to_shorter``
   * - T2
     - A relock whose new pulse came within about 200 cycles of the flush
       end, with CFR on. Old-frame samples still in the CFR stages met the
       lock, which cleared the marker flags, so a peak just before the lock
       took its excess from the new threshold and its pulse from the latest
       bank, and with ADVANCE within about 45 cycles of ADVANCE_MAX the first
       commit after the lock loaded the bank that an old pulse still read.
     - medium
     - The timer holds the flush of a relock for FLUSH_DRAIN = 1,024 cycles,
       longer than the back end needs to empty (2 + L_OUT + 4 x 63 = 763
       cycles), so no sample of the old stream is in the DUC, mixer or CFR
       at the next lock. ``STATUS[2]`` (flush busy) covers the drain, so
       software sees when a pulse can lock. ``tba_cfr`` asserts that no
       sample entered it in the CFR_LAT cycles before a lock.
     - top-level runs ``tb_top:relock_quick`` (CFR on, frequent peaks, a
       pulse inside the drain ignored, lock at the earliest pulse, every
       port word zero up to the new first gate, both stages checked sample
       by sample), ``tb_top:relock_quick_bypass`` (accuracy check) and
       ``tb_top:relock_quick_max`` (ADVANCE_MAX with a table change at the
       first commit), unit runs ``tb_timer:timer_drain_*``,
       ``tb_timer:timer_relock``, ``timer_relock_late`` and
       ``timer_relock_idle`` (flush end and ``o_flushing`` cycle by cycle)
   * - T3
     - The specification held that a relock could bring the next commit into
       the table load of the one before. No commit follows a relock, and the
       first commit after a new lock is at least 1,042 cycles after the last
       one, against a load of 192 cycles.
     - low
     - No RTL change. The specification now states that a commit never falls
       inside a load. The register file still holds a table write until a
       load ends.
     - unit runs ``tb_regs:regs_load`` (commits that restart a load after 1,
       191, 192 and 193 cycles), ``tb_regs:regs_load_write`` (a table write
       held until k + 194) and ``tb_regs:regs_load_restart_write`` (a table
       write held across a load restarted in k', updated and answered in
       k' + 194 and read as the old value up to then, each load and frame
       bank taken from its own commit), ``tb_cpw:restart_s1`` and
       ``tb_cpw:restart_s2`` (window loads cut inside TBL_WIN0 and inside
       TBL_WIN1, a symbol starting during the restart keeps the old table and
       later symbols take the restarted one, sample by sample), and
       ``tb_cfr:cfr_restart_s0``, ``tb_cfr:cfr_restart_s1`` and
       ``tb_cfr:cfr_restart_first_s0`` (pulse load cut after 40, 63 and 1
       taps, a marker during the restart keeps the old pulse and the next
       marker takes the new one). With the relock drain two commits at the
       top level are at least about 1,057 cycles apart, so a load can no
       longer restart there.
   * - T4
     - Writes are served one at a time, so a doorbell written right behind a
       table write held by a load waits up to about 194 cycles, which the
       architecture notes denied. A doorbell close to its deadline can turn
       late.
     - low
     - The architecture notes now say so and ask software to ring
       time-critical doorbells before writing the next frame's tables.
     - unit run ``tb_regs:regs_load_doorbell``: a doorbell issued right
       behind a table write held by the load of a commit in k (the write in
       the commit cycle, inside the load and in its last held cycle) is
       accepted only after the held write's response in k + 194, and its
       pulse and response come in k + 196. Behind a load restarted in k' they
       come in k' + 196. ``tb_regs:regs_load_write`` shows that a register
       write alone inside a load is not held.
   * - H1
     - A relock while a job waits in the grid store's queue behind the
       running one (``tb_top:stress_s1``, ring 0 aborted in cycle 174,428,
       relock in cycle 227,648). The grid store dropped the queued job at the
       flush, so it never reached the IFFT, while the scheduler held the job
       and its eight pages until its done. The scheduler's busy stayed high,
       so the flush never ended and no pulse could lock the block again.
     - high
     - The grid store has no flush input and runs every job it has taken,
       the queued one included. The IFFT reports its done, the scheduler
       returns its pages, and the flush ends at most one job later than
       before. The reader asserts that a queued job is only ever removed by
       its load.
     - unit runs ``tb_grid:flush`` and ``tb_grid:flush_late`` (a second job
       queued early or within the last 16 bins of the running one, both give
       all their bins and slot pulses, idle within 4,128 cycles of the second
       start), top-level runs ``tb_top:stress_s1`` to ``stress_s4``
   * - X1
     - Carrier 0 uncompressed at 6 RBs with the smallest slot stride (1,216
       bytes). A commit moves it to 100 RBs, so antenna blocks packed by RB
       count end 19,264 bytes into the slot and overwrite about 15 slots that
       software still owns, and run past the ring's end. Compressed to
       uncompressed and PRACH format 4 to 0 do the same.
     - high
     - Antenna blocks sit at a fixed block stride per ring. At every slot
       start the write master checks that the data fits the block and slot
       strides; a slot that does not fit is not written, is counted and
       raises an interrupt. The specification gives the strides that hold
       every setting (19,264 bytes for symbols, and 13,632 for PRACH, since
       strides are multiples of 64 bytes).
     - top-level runs ``tb_rx_top:reconfig_ok`` and
       ``tb_rx_top:reconfig_small`` (6 RBs compressed to 100 RBs
       uncompressed on carrier 0 at a commit while carrier 1 runs, with
       strides that hold and with strides too small, a port assertion that
       no write leaves its slot), ``tb_rx_top:reconfig_relock`` (the same
       change across a relock with strides too small),
       ``tb_rx_top:prach_size`` (PRACH format 4 to 0 across a relock with
       PRACH strides that fit format 4 only), unit run ``tb_rxdma:size``
       (symbol strides just enough and 64 bytes short, and a slot stride
       below the header and three block strides, which the write master's
       proof found passing the check before its compare was made signed),
       write master proof ``formal/rxdma.sby`` (every block inside its slot
       when the slot stride leaves 160 bytes past three block strides)
   * - X2
     - FDD PRACH format 1 in subframe 9 of an even frame: 404 of its 1,024
       samples fall in frame f and 620 in frame f + 1. A commit at that
       boundary changes the PRACH frequency, format or shift in the middle of
       the sequence, and the slot still says good.
     - high
     - The occasion record carries every PRACH setting, and the capture unit,
       the FFT and the write master use that copy until the last repetition
       ends. New settings apply to occasions that start in the new frame. An
       occasion that would start while the carrier's previous one runs is
       skipped and counted.
     - unit runs ``tb_prach:x2`` (formats 1 and 3 in subframe 9 running into
       the next frame, followed by an occasion with other settings) and
       ``tb_prach_occ:fdd`` (subframe 9 occasions); top-level run
       ``tb_rx_top:prach_x2`` (format 1 on both carriers in subframe 9
       with a commit that changes the PRACH frequency, format and shift at
       that frame boundary, checked against the model) and the release run
       ``tb_rx_top:prach_x2_f3`` (the same with format 3 on carrier 0, in an
       even frame); ``tb_rx_top:prach_skip``
       (occasions inside running ones skipped and counted)
   * - X3
     - Adding the receive path to the downlink block puts its storage at
       about 2.2 Mbit against the requirements' limit of 1.1 Mbit. The first
       pool estimate (128 pages) was also above the worst case.
     - high
     - The receive path is a block of its own, ``tba_rx_top``, with its own
       registers, timer, write master and interrupt. The downlink block and
       its limit do not change. The receive block's budget is 1.1 Mbit.
       The pool is sized from the derived worst case. The derivation later
       gave 120 pages against 112, and the FFT now keeps only the packed
       bins in the job's first pages and returns the others after their
       reads, the window unit lists those parts first, and no PRACH job
       starts in a window's tail. The worst case then needs 113 pages, and
       the pool has 113.
     - ``make synth`` (storage of each block and of each unit), top-level
       runs ``tb_rx_top:pool_high`` (aligned carriers with write
       back-pressure, exactly the derived high-water mark) and
       ``tb_rx_top:pool_worst`` (the derived worst case on purpose, no
       window or capture lost, high-water mark at most the derived bound),
       ``tb_rx_top:prach_tail_before``, ``prach_tail_first``,
       ``prach_tail_mid`` and ``prach_tail_last`` (a PRACH job ready in the
       sample before a window's tail starts at once, and one ready at the
       first, a middle and the last sample of the tail only after the tail
       and the window's symbol jobs)
   * - X4
     - RX_DELAY of -8,454 cycles is 2 mod 4 and 10 mod 16, so the uplink
       frame starts between ADC samples, no sample is the programmed one,
       and PRACH sample 0 is off the decimated grid. An ADC valid phase other
       than the DAC's made every word a cadence error.
     - medium
     - The frame starts at the first ADC sample at or after the programmed
       cycle. The word phase is taken from the valids while unlocked, and
       the 4:1 and PRACH decimation phases follow from the frame start, so
       every frame start is a 30.72, 7.68 and 1.28 Msps sample.
     - unit run ``tb_rx_timer:phases`` (RX_ADVANCE at all 16 values mod 16
       against all four valid phases), top-level runs
       ``tb_rx_top:crand_s1`` to ``crand_s4`` (RX_ADVANCE at 10, 15, 3 and 4
       mod 16 with valid phases 1, 2, 3 and 0, so the frame start falls 3, 1
       and 2 cycles before an ADC sample in the first three runs and on one
       in the fourth, every bin checked against the model) and
       ``tb_rx_top:prach0`` to ``prach4`` (every format with the frame start
       1 to 3 cycles before an ADC sample, every PRACH bin checked against
       the model)
   * - X5
     - The header write of slot 5 returns SLVERR, and the producer index
       advances anyway, so software reads the header of slot 5's previous lap
       (old tag, status good) over new data.
     - medium
     - On a header write error the producer index does not advance, the
       ring and slot index go to an error register, the bus-error interrupt
       rises, and the ring stops until software restarts it.
     - top-level runs ``tb_rx_top:slverr_data`` (the antenna's status bus
       error, slot published) and ``tb_rx_top:slverr_hdr`` (nothing
       published, ring in ERROR, restart), unit runs ``tb_rxdma:errors_s1``
       and ``errors_s2``
   * - F1
     - The unit sends nothing for symbol k of stream 0, whose slot has been
       free since k - 1 was read. Frames of k + 1 arrive, match an open
       symbol and land in the free slot, so k goes on air with k + 1's grid
       and k + 1 reads zeros. A duplicate of an old frame after its slot
       freed lands the same way and blocks k + 1's PRBs as duplicates.
     - high
     - Each stream's slot is bound to one symbol, the oldest open one
       without a grid done or grid error, from its free to its next free. A
       frame is matched against that symbol only: a later tag is early and
       an earlier one late.
     - top-level run ``tb_fh_top:err_time`` (a symbol with no frames, a zero
       symbol and FH_MISSING, then early frames of the next, and a duplicate
       of an old frame after its slot freed, FH_LATE and no write, every
       sample against the model), unit runs
       ``tb_fh_sym:f1_empty_symbol_then_early`` and ``early_late_wrap``, and
       the bounded proof ``fh_sym`` (a grant only to a frame with the bound
       symbol's tag)
   * - F2
     - The stream-side reset falls inside a frame's PRB. FIFO entries hold
       only the beat, so the core side reads the next frame's headers and IQ
       as the rest of the cut one and commits it, and the next frame is
       lost with no counter. A FIFO overflow fails the same way, and
       pointers reset on one side alone disagree.
     - high
     - Every entry carries a start-of-frame and a cut bit, a cut frame
       commits nothing and is counted, the parser drops an unfinished frame
       at the next start of frame, both pointer sets are held at zero while
       either reset is asserted, and padding is accepted only in a
       minimum-size frame.
     - top-level runs ``tb_fh_top:resets`` (each reset alone in mid-frame,
       the cut frame in FH_CORRUPT, a frame in the first stream cycle after
       each reset dropped and uncounted, then a good frame of another stream
       that commits) and ``tb_fh_top:overflow`` (FH_OVERFLOW and interrupt
       bit 16, then a good frame of another stream that commits), unit runs
       ``tb_fh_cdc:stream_reset``, ``core_reset``, ``both_resets``,
       ``resets_min_fast``, ``resets_min_slow``, ``overflow_600`` and
       ``resets_overflow``, ``tb_fh_parse:cut`` and ``sof_inside``, and the
       bounded proof ``fh_cdc``
   * - F3
     - The eAxC table could change only with the ingress disabled, and a
       disable cleared every mask and open symbol. Bringing up carrier 1
       while carrier 0 is on air zeroed bins of carrier 0 jobs that had
       already reported their grids, with no counter.
     - high
     - Filters and the eAxC table take effect for frames that start after
       the write, with the ingress running. A disable only stops the intake.
       A mask clears only at its slot's free, its job's zero or a flush.
     - top-level runs ``tb_fh_top:bringup`` (carrier 1's eAxC entries
       written while carrier 0 runs at full load, carrier 0 against the
       model) and ``tb_fh_top:disable`` (a disable and re-enable in mid-frame
       and a relock flush in mid-frame), unit run
       ``tb_fh_sym:f3_job_zero_slot_free``, and the bounded proof ``fh_sym``
       (a slot's mask stable from its grid done to its free)
   * - F4
     - A frame for symbol k is still arriving at k's seal. It commits
       nothing but keeps writing PRBs into the slot, which holds the grid
       reader's job load for up to 450 cycles, and at 10 Gb/s a write can
       meet the read of its own RB.
     - medium
     - From the seal on the rest of any frame for the sealed symbol writes
       nothing. No PRB is written into a slot after its grid done, grid error
       or seal, and a seal's reports wait until the PRB unit has no granted
       beat left.
     - top-level run ``tb_fh_top:seal_cut`` (a frame cut by its seal at
       156.25 and at 390.625 MHz, FH_LATE, zero symbols), unit run
       ``tb_fh_sym:sealcut``, the bounded proof ``fh_sym`` (no grant after a
       seal, grid done or grid error), and the grid store's write-after-start
       assertion in every run
   * - F5
     - Only the gray pointers and the reset synchronizers were named as
       crossings. The 76-bit entries, written on the stream clock and read
       into core registers, would be cut by clock groups, so a layout could
       give them more than a core period, unseen by any simulation.
     - medium
     - The FIFO array sits in a two-clock flop wrapper, and the entry paths
       are bounded to one core period by a maximum delay like the pointers
       and the reset levels.
     - the constraints' fronthaul clock section, and the layout of
       ``tba_fh_cdc`` at both corners (``make pnr-tba_fh_cdc``), where the
       crossing paths are timed in their own path group against the
       2,034 ps bound, the worst at +1,499 ps at WC (an entry of the array
       into a core register) and +1,869 ps from the core clock to the
       stream clock
