Known issues
============

Each line is a missed target, a failing test that stays in the suite, a
weakness of the design or its checks, or a feature not yet built, with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Hold at 50 ps met with many delay cells
     - Every unit now meets hold at 50 ps of uncertainty, because hold repair
       may add as many delay cells as the unit has cells. The cells cost
       area (from a fifth of the unit's own cells in ``tba_pool`` to more
       than its own cells in ``tba_rxsched`` and ``tba_rxdma``), and some BC
       hold margins are thin (``tba_rxfft`` +1.79 ps, ``tba_fft`` +4.07 ps,
       ``tba_dac`` +5.05 ps). The limit reaches the flow's repair calls
       through ``syn/hold_buffers.tcl``, which wraps a procedure of the flow
       scripts, so a new release of those scripts can drop it without an
       error. Registering the CP unit's hand-over record on entry would save
       about 3,800 of its delay cells and has not been done.
   * - Unit port budgets
     - Every unit is laid out alone with 600 ps of input and 600 ps of output
       delay on every port. In the downlink block and in the receive block a
       path through two units is therefore budgeted more than one period of
       2,034 ps in total (600 + 600 ps of port delay plus the logic inside
       each unit) and is timed by no layout. Only the synthesis estimate of
       the whole block covers such paths.
   * - Thin synthesis margins
     - The three blocks meet the synthesis estimate by 27 ps (``tba_top``),
       8 ps (``tba_fh_top``) and 5 ps (``tba_rx_top``), and the units
       ``tba_fh_parse``, ``tba_sched`` and ``tba_cfr`` alone by 2, 4 and
       4 ps. Synthesis trades spare time for area, so small RTL changes can
       turn these either way.
   * - Random aborts around a relock judged by the run itself
     - The shared reference model of ``tb_top`` handles one abort per
       carrier, so ``flush_abort_runs`` works out the outcome of each symbol
       from the ring-order and stop rules itself. Symbols whose start falls
       within 200 cycles of an abort may be served or zero, and the run
       accepts either per stream. On the present design every such stream
       was served, so the zero outcome has been checked only on the design
       before the scheduler's flush mend.
   * - Accuracy at low signal level
     - The error floor of the chain is about -78.5 dBFS. The 60 dB target
       holds at the tested levels (about -8 dBFS rms), but below about
       -18.5 dBFS rms it would be missed. The constrained-random runs keep
       the gains at or above 0x4000 for that reason.
   * - Scheduler proofs with a cut-down environment
     - The progress proof leaves the hand-off, the page allocator and, except
       in its ``order`` task, the deadline-order choice free, and proves the
       order only with an 8-bit time. The hand-off proof covers hand-off order
       per stream, one grid per stream and job accounting, but leaves the
       deadline-order choice, the page allocator and the deadline flags free
       and assumes the behaviour of tba_dma, tba_grid, tba_fft and the timer
       at the scheduler's ports (a grid only into a free slot, a start taken
       at once, one done per start, records in time order). No proof of
       those units discharges these assumptions. Not proved: that every job
       is handed over by T - CPW_READAHEAD (only that the oldest finished job
       of a stream is picked at once when the hand-off is idle), and the
       page return after a flush. Every hand-off property also runs as a
       concurrent assertion in simulation, in the unit and top-level runs,
       through the checker bound to tba_sched. There it holds only on the
       stimulus of those runs, and of the proof's assumptions only the grid
       report into a free slot, the start taken at once and a done only for
       a running job are checked.
   * - Cover bins not reached
     - Three bins of the test plan are not hit by the CI runs. A
       late symbol cannot happen at the top level, because a job is ready by
       its grid deadline and the IFFT starts the eight jobs of a symbol time
       long before the start deadline; the unit runs ``tb_cpw:late_s1`` (in
       CI) and ``late_s2`` (release list) cover the late path. Relock to a pulse in the same phase
       or one cycle off the old train needs a frame-long wait after the lock,
       so only the release runs reach it (``make timing20``).
       ``dv/cover_unmet.txt`` gives the reason for each, and
       ``make coverage`` lists them.
   * - RTL lines and branches that only the release list reaches
     - On the RTL of the run list split, 12 line and branch points were hit
       by the release list's runs in Verilator and by no run of the landing
       list: the descriptor checks for a bad tag, a late action and the
       error reason in ``tba_dma_ring`` (lines 263, 266, 272, 444, 481, 512
       and 519, reached by the other seeds of the DMA unit's random and
       error runs), the negative saturation value of the IFFT's butterfly
       and writer (``tba_fft_bf`` 47, ``tba_fft_writer`` 108, the release
       seeds of ``tb_fft:grids_s1``), the default arms of the twiddle and
       NCO quadrant cases (``tba_fft_twiddle`` 119, ``tba_mix_nco`` 139) and
       the window length read-back of a carrier in ``tba_regs`` (493,
       reached by ``delay_change``). Each depends on a random draw of a case that the
       landing list runs with one seed. The line numbers are those of that
       RTL. On the release 1.1 RTL the landing list gives 94.3 % of lines and
       95.1 % of branches over both blocks (``make coverage``).
   * - Receive pool without margin at its derived worst case
     - The pool notes derive a need of 113 pages at the worst case (aligned
       carriers, PRACH formats 2 or 3 finishing on all eight streams just
       after the symbol windows, the write channel stopped 2 us in each job,
       FFT_ADV rising by 127 at that frame start), and the pool has 113, so
       the margin there is zero. It rests on a 10-cycle gap: the FFT gives
       back the first page of the third symbol job 10 cycles before the next
       windows take their second pages. ``tb_rx_top:pool_worst`` reaches the
       case and measures 113 pages. A 114th page would put the block at
       about 1,105,400 bits, over its budget, and the storage that other
       receive units could give back without a change of behaviour is about
       2,600 bits. Every other row of the pool table leaves 4 or more pages.
   * - PRACH format 4 job push at its limit
     - A format 4 job left the capture unit 271 cycles after its stream's
       last sequence beat, or 272 when the window unit held the pool port,
       where the specification allows 270. The 275 cycles seen at the FFT
       port were that push and the scheduler's 3 cycles, which PRACH and
       symbol jobs share. The capture now takes its samples straight from
       the decimator's and the format 4 path's registers, and a write that
       finds the queue empty goes straight to the output register, so a
       format 4 job leaves after 269 cycles, or 270 with the port held, with
       no margin left. Formats 0 to 3 leave at most 3,356 cycles after the
       beat. A monitor in ``tb_rx_top`` and the ``tb_prach`` check now read
       the push itself.
   * - Frame-long sub-cases that run in the release list only
     - Each block's landing list keeps at most three runs of a frame or
       more. The downlink's single-change frame-long runs are gathered into
       ``frame_changes`` and ``cfr_switch_both``, but four of their
       sub-cases cannot share those runs, because each carrier takes one
       window change per commit and carrier 0 takes the RB change: a window
       table change at an unchanged length (``win_change``, carrier 1), a
       table change from a non-zero length (``win_table``, carrier 0), a
       window growth at full scale with two full-scale carriers summed on
       one antenna (``win_table_full``), and a stage 1 switch while stage 0
       is bypassed (``cfr_switch_s1``). They run in ``make regress`` only.
       The receive block's frame-long release runs are ``reconfig_ok`` (6
       to 100 RBs at a real commit with strides that hold), ``prach_x2_f3``
       (format 3 in subframe 9 across the PRACH settings commit, where the landing
       list's ``prach_x2`` draws format 1), the three frame-periodic runs,
       ``tb_prach_occ:nosof`` (a frame start that never comes), the
       even-frames-only runs ``prach_cfg_even`` and ``prach_cfg_even_odd``,
       ``win_frame_end`` (FFT_ADV and CP changed at a commit) and
       ``commit_u12`` and ``commit_u20`` (TDD pattern, UPPTS and CP masks
       changed at a commit).
   * - Receive block laid out unit by unit
     - Every receive unit and the pool meet timing at both corners on their
       own, and the whole-block synthesis estimate covers the paths between
       units, but no path through two units is timed on a layout. Five units
       have paths from an input port straight to an output port
       (``tba_rx_timer`` from ``i_relock`` to ``o_locked``, ``tba_rxsched``
       from ``i_free_valid`` to ``o_win_ret_ready``, and ``tba_rx_regs``,
       ``tba_rxwin`` and ``tba_prach_occ`` from ``i_rst_n``), each with at
       least 572 ps to spare in its own unit.
   * - Per-bin accuracy bound broken by a low-level tone
     - ``tb_rx_top:comp_tone`` fails in both simulators and stays in the
       landing list as a known failure. With one tone of a few LSB per
       stream on a 100 RB carrier, empty RBs carry spurs of 5 to 8 LSB, up
       to 1.61 times the per-bin bound of the accuracy notes. The stream and
       rotation roundings become periodic with such a tone, so their error
       gathers into a few bins. The model with only those two roundings and
       an exact FFT shows the same excess (1.64, 1.17 and 1.66 times on
       antennas 0, 2 and 3), so the bound, which takes the rounding errors to
       be independent of the signal, is what fails, not the rounding rule.
       The bound is not widened. ``comp_tone_s7`` (seven FFT shifts) passes.
   * - DDC saturation alone not checked
     - The specification says a DDC saturation leaves a slot's saturated
       bit clear. No run can show this, since a stream sample beyond 16 bits
       also takes the FFT's input out of range, so the rule is unchecked.
   * - PRACH 60 dB rule out of reach at some settings
     - The accuracy notes ask every PRACH repetition to reach 60 dB, but the
       capture and output roundings set a floor that no setting can lift.
       With the largest PRACH_SHIFT (0x7FF) the bins reached 38.9 to
       40.1 dB, and with a PRACH NCO word that puts the capture band in the
       DDC's stop band (0x80000000, 0x7FFFFFFF) 6.4 to 16.9 dB, each bin
       still inside its error bound. PRACH_SHIFT 0 reaches 60 dB only with
       the preamble 20 dB above the data (53.0 dB at the usual level). These
       settings have no passing run, and the PRACH edge runs
       (``prach_cfg_*``) keep to settings that reach the target. The run of
       the largest NCO word (0xFFFFFFFF) cannot tell it from word 0 by its
       bins.
   * - Receive accuracy margin of PRACH
     - The PRACH bins reach 62.9 to 69.6 dB against the 60 dB target over
       the CI runs. Nothing in the PRACH path adds gain, so the 16-bit
       capture rounding sets the floor, and a stream gain well below 1.0
       would miss the target. The PRACH runs keep the stream gains at 0.9 to
       1.0 of their allowed maximum for that reason.
   * - Receive block's control proved only in part
     - The write master's AXI write rules, header order, producer index
       steps and header error stop are proved by induction
       (``formal/rxdma.sby``), but its flush drain is checked to depth 24
       only, since induction on the drain bound did not close. The proof
       assumes that each slot stride leaves 160 bytes past three block
       strides, because it lets a later antenna carry more beats than the
       first, which the packer never does. The scheduler's proof
       (``formal/rxsched.sby``) cuts out the page allocator, compares jobs
       on 15 of their bits, and proves one hand-off or drop per pushed job,
       not one job per stream of each admitted record, which only
       ``tb_rxwin`` checks. Its drain bound is proved by induction but
       leaves out the cycles in which other returns or the packer's frees
       hold off the drain's return, since nothing bounds them: the drain
       ends within 237 cycles that were not held off, and a return held
       more than three cycles in a row is seen in ``tb_rxwin:flush``. A
       fault that ties the drain's return ready low would therefore not be
       caught by the proof. Of the unit runs, ``tb_rxwin:flush`` catches it
       in both simulators. A drain that ends with jobs still queued cannot
       be seen at all while the flush is held until the scheduler is idle,
       and the proof passes with it. The two proofs take about 3 and 1.5
       minutes of CPU in CI.
   * - Write master held busy by a one-cycle flush
     - A flush of one cycle, in the cycle after a slot's first block is
       taken, leaves the write master's ``o_busy`` high with nothing in
       flight. The block's own flush lasts at least 1,024 cycles and ends
       only when every unit is idle, so it never does this, and the
       assertion ``a_flush_held`` checks the rule in every simulation. The
       unit does not recover from such a pulse by itself.
   * - PRACH slot latency not specified
     - The specification gives no bound from a PRACH sequence's last sample
       to its published slot. The PRACH runs wait the testbench's margin of
       120,000 cycles. Latencies of 10,700 to 39,500 cycles were seen.
   * - PRACH history depth of 35 words
     - The PRACH decimator keeps 35 history words per stream behind a 6-bit
       address, so the design lint warns that a read could pass the last
       word. Assertions in ``tba_prach_fir`` check every history read and
       write address in simulation, and none has failed.
   * - Receive lock control written apart from the downlink timer's
     - The receive timer's lock, relock and pulse check follow the downlink
       timer's rules but are written in ``tba_rx_timer`` of their own, since
       sharing them would have meant reworking the released downlink timer.
       A search for repeated code pairs no logic between the two beyond a few
       lines of the same shape.
   * - RTL points that no run can reach
     - The drop arm of the packer's FIFO (``tba_rxpack_fifo``) is tied off,
       since only the write master's buffer drops. The ``i_sop`` arm of the
       FFT writer's last-job update (``tba_fft_writer``) is dead, because a
       sample with ``i_sop`` never sits at the last position. The window
       unit's arm for a window whose record was never decided
       (``tba_rxwin``) is ruled out by the specification's 17-sample rule
       and flagged by an assertion. They stay uncovered, without exclusions.
   * - Checks that a planted fault showed to be weak
     - Holds of 260 to 263 samples pass every top-level tail run but
       ``prach_tail_edge``, whose first format 4 job becomes ready in sample
       0 of the tail, so that run alone tells them from the specified 264.
       The frame-periodic release runs send the same samples in every frame,
       so a fault that only shows when the data or the NCO phase at a frame
       start change would pass them (the other runs draw both).
   * - Receive model's commit in the 16 cycles before a frame start
     - The specification lets a request or a shadow write made in the last
       16 cycles before a frame start take effect at that frame or at the
       next commit. The receive testbench's model always takes it at that
       frame, and the design at the next commit, so a run that wrote in
       that window would fail. No run writes there, and ``regmap_commit``
       checks the design on either side of the window.
   * - Receive runs not yet written
     - UPPTS is changed at a commit only from 1 to 2 and from 2 to 0
       (``commit_u12``, ``commit_u20``, release list). Bus error checks read
       the ring registers hundreds of cycles after the error, so the cycle in
       which ERROR is entered is not checked at the top level, and the data
       of an errored burst is not read back. Wrap of PROD at 1,024 slots
       runs only in ``tb_rxdma``.
   * - Receive behaviour the specification leaves open
     - The specification gives no bound on how soon a stopping ring reads
       STOPPED after its last header response. The ``ring_stop`` run allows
       1,000 cycles, and the ``meters`` run still allows any window start and
       16 samples either side.
   * - Fronthaul build not yet signed off
     - ``tba_fh_top`` is on main with its unit and top-level runs, its
       synthesis, layouts, equivalence checks and gate-level runs, and its
       20-frame, TDD and 156.25 MHz release runs in the team's simulator.
       Its release has not run in full: the whole release list in both
       simulators (``make regress``, which also runs those frame-long runs
       in Verilator, the ``_s2`` seeds and ``rb_change_wrap``), and the
       downlink's 20-frame and relock runs on the moved core
       (``make timing20``). ``VERSION`` stays 0x00010001 in both builds
       until they have.
   * - Fronthaul proofs bounded
     - ``fh_cdc`` checks its properties to depth 30 of the global clock with
       the core clock the faster one, which covers the first frames after a
       bring-up but not a later reset or an overflow mark (its
       ``cover_deep`` task, not run by default, reaches those at depth 52).
       ``fh_sym`` checks to depth 14, which takes in the first commits. Its
       induction needs invariants that the harness does not have, and the
       ``pdr`` and ``free`` tasks of ``fh_cdc`` did not close in 40
       minutes. Every property also runs as a concurrent assertion in the
       unit runs, through the checkers bound to both units.
   * - Stream resets shorter than the specified 8 cycles
     - A core reset of one or two cycles during a bring-up can let the core
       side read a stale FIFO entry (found by the ``fh_cdc`` proof with
       short resets allowed). The specification asks for 8 cycles of the
       slower clock, and the proof and the unit runs keep to that.
   * - Overflow mark lost to a stream reset
     - If the stream side is reset while an overflow cut mark waits for
       room, the mark is lost, and the frame counts FH_CORRUPT instead of
       FH_OVERFLOW. Only a stream beyond its specified rate overflows.
   * - Grid done after the last beats checked in the unit run only
     - The PRB unit now claims a frame's END while the beats of its last PRB
       may still be written, and the symbol unit holds every grid done until
       the PRB unit's pending flag falls. The PRB unit's assertion that an
       END waits for its beats went with that change. No assertion in the
       RTL states the new rule at the ports, because a report that waits in
       its register may leave while another stream's beats are written.
       ``tb_fh_sym`` fails a grid done of a stream whose writes are pending,
       and the top-level runs check every sample.
   * - Fronthaul unit runs kept apart from races
     - ``tb_fh_sym`` keeps its queries and claims a few cycles away from
       seals, slot frees and zero notices, never overlaps a query with the
       previous frame's END, and checks report and counter timing within
       windows of 12 and 16 cycles. ``tb_fh_parse`` never flushes while a
       query is outstanding. The proofs cover those cycles to their depth.
   * - Fronthaul cases no run reaches
     - No run saturates a fronthaul counter or counts and clears one in the
       same cycle, loses frames while an overflow mark waits for room, or ends a frame with a last beat without TKEEP bits (the unit
       runs of the parser send the last). The top-level model counts
       FH_DUPLICATE only in frames that commit, where the specification
       counts a refused PRB whether or not its frame commits later. No run
       sends a duplicate in a frame that then fails, so the two agree on
       every run, but the model would be wrong on one. The top-level
       minimum-frame runs keep the 20 idle bytes in whole beats, so frames
       of 88 and 144 bytes go at 14 and 21 beat times where the rate allows
       13.5 and 20.5 on average. The 60- and 116-byte frames go at the exact
       rate. The core side needs 12 cycles per one-PRB frame against 12.2 of
       arrival at 402.84 MHz, so a stall beyond those the runs plant is
       worked off only over about five frames per cycle of stall.
   * - Two-clock equivalence without the control rule
     - ``tba_fh_cdc`` and ``tba_fh_top`` have two clocks, and their
       equivalence jobs turn the control rule off, without which the check
       ends with no verdict. Their pass lines say that glitches on clocks
       and resets are not looked for; the crossing rests on the stream FIFO's
       proof and unit runs.
   * - CI time above its budget
     - ``.ci/run`` on this landing, on a clean clone with an empty HOME and
       nothing else running on 8 cores, passed in 24.3 minutes of wall time
       and 166 core-minutes (9,573 s user, 385 s system), above the 120
       core-minutes allowed and the 90 aimed at. The top-level lists take
       most of it: from the run's own timings, ``tb_rx_top`` about 60
       core-minutes in the two simulators, ``tb_top`` about 35 (25 of them in
       the coverage build of Verilator) and ``tb_fh_top`` about 11. On a
       machine with two cores the run would take well over an hour. Running
       each top-level line of the landing list in one simulator only, with
       the release list keeping both, would bring it near the budget. That
       has not been done, because it changes what each landing checks in
       the team's simulator.
