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
   * - A relock after a ring abort can leave the flush busy for good
     - ``tb_top:stress_s1`` (seed 201, the simulator) aborts ring 0
       (``RING_CTRL`` = 3) in cycle 174,428 and leaves it idle, then
       relocks in cycle 227,648 (output time 126,570). ``STATUS[2]`` still
       reads 1 30,000 cycles later, so no pulse can lock the block again.
       No AXI transaction is open and both rings are idle, or running once
       enabled again during the flush, so the DMA has drained. The timer's
       Relock section and the DMA's flush rules ask for the flush to end at
       relock + 1,025 or as soon as every unit has drained. Trial runs of
       the same seed with the relock moved gave: still busy 300,000 cycles
       after a relock in 227,648, hangs alike for relocks in 225,430 to
       229,430, the flush ending in cycle 235,295 for relocks in 231,430
       and 233,430, and the flush ending within 2,525 cycles for relocks
       in 176,430 to 223,430 and in 239,430 to 254,430. The same hang ends
       ``tb_top:stress_s4`` in the simulator and ``tb_top:stress_s1`` in
       Verilator, which draws other plans from the same seeds. Both runs
       stay in the suite and are listed in ``dv/known_failures.txt``.
   * - CI wall time above half an hour
     - ``make ci`` (``.ci/run``) took 41.5 minutes on 8 cores before its
       coverage step, against the aim of 30. The two simulators, the proofs
       and the mutants already run side by side. The long pole is the
       thirteen frame-long top-level runs (5.2 to 5.5 million cycles each)
       in the instrumented Verilator model, 9 to 12 minutes each.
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
