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
     - Three of the 75 bins of the test plan are not hit by the CI runs. A
       late symbol cannot happen at the top level, because a job is ready by
       its grid deadline and the IFFT starts the eight jobs of a symbol time
       long before the start deadline; the unit runs ``tb_cpw:late_s1`` and
       ``late_s2`` cover the late path. Relock to a pulse in the same phase
       or one cycle off the old train needs a frame-long wait after the lock,
       so only the release runs reach it (``make timing20``).
       ``dv/cover_unmet.txt`` gives the reason for each, and
       ``make coverage`` lists them.
   * - Receive pool below the derived worst case with PRACH formats 2 and 3
     - The pool notes derive a worst case of 120 pages: all eight symbol
       windows finishing together, PRACH formats 2 or 3 finishing on all
       eight streams with their second repetitions filling, write latency of
       2 us and FFT_ADV rising by 127 at that frame start. The pool has 112
       pages, which holds every case with format 0, 1 or 4, because 120
       pages would put the receive block at about 1,154,000 bits of storage,
       over its budget of 1.1 Mbit (``make synth`` measures 1,088,758 bits
       with 112). In the rare combination above a window or a capture finds
       no page: that antenna is reported lost and the overrun counter counts
       it, so no data is corrupted, but the target of no lost slot under that
       load is not met. No run reaches that combination yet.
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
       The receive block's ``reconfig_ok`` (6 to 100 RBs at a real commit
       with strides that hold) is a release run too, beside
       ``reconfig_small`` and ``prach_x2`` in the landing list.
   * - Receive block not laid out
     - ``make pnr``, ``make equiv`` and the gate-level runs cover the downlink
       units only. The receive block was synthesized at the slow corner
       (``make synth``: 322,723 cells, +26 ps estimated setup slack) but not
       placed and routed, not proved equal to its RTL, and not run at gate
       level. A release must add its units to the layout flow.
   * - Saturation status of a receive symbol next to a saturating one
     - The downlink FFT reports a saturation event without naming the job,
       so the receive FFT unit marks every job that was inside the FFT at
       that moment. A symbol whose neighbour saturated can be marked
       saturated in its slot header although its own bins did not saturate.
       The counter is exact. Marking exactly would need a per-job flag out of
       ``tba_fft``.
   * - Receive accuracy margin of PRACH
     - The PRACH bins reach 62.8 to 71.5 dB against the 60 dB target over
       the CI runs. Nothing in the PRACH path adds gain, so the 16-bit
       capture rounding sets the floor, and a stream gain well below 1.0
       would miss the target. The PRACH runs keep the stream gains at 0.9 to
       1.0 of their allowed maximum for that reason.
   * - No proof of the receive block's own control
     - The receive block reuses the downlink page allocator, whose proofs
       stand, but its job queues, admission rule, write master ordering and
       flush are checked only by assertions in simulation. No SymbiYosys
       proof covers them.
   * - Receive lock control written apart from the downlink timer's
     - The receive timer's lock, relock and pulse check follow the downlink
       timer's rules but are written in ``tba_rx_timer`` of their own, since
       sharing them would have meant reworking the released downlink timer.
       The duplicates tool pairs no logic between the two beyond a few
       lines of the same shape.
   * - Downlink sign-off runs not repeated after the shared modules
     - ``tba_dac`` (meters in ``tba_meter``), ``tba_regs_cnt`` (counters in
       ``tba_cnt_bank``), ``tba_grid_comp`` (compression rule in
       ``tba_grid_pkg``) and ``tba_pool`` (page count and port parameters)
       changed so that the receive block can share them. Every downlink unit
       and top-level run of CI passes on them, and the storage of the
       downlink block is unchanged (``make synth``), but ``make pnr``,
       ``make equiv``, ``make equiv-synth-tba_top``, the gate-level runs and
       ``make timing20`` were not run again in this landing.
