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
   * - CI wall time above half an hour
     - ``make ci`` (``.ci/run``) took 41.5 minutes on 8 cores before its
       coverage step, against the aim of 30. The two simulators, the proofs
       and the mutants already run side by side. The long pole is the
       thirteen frame-long top-level runs (5.2 to 5.5 million cycles each)
       in the instrumented Verilator model, 9 to 12 minutes each.
   * - Peak-cancellation switch at the top level checks stage 0 only
     - ``tb_top:cfr_switch`` sets stage 1's thresholds above stage 0's to keep
       peak decisions clear of near-ties, so stage 1 finds almost no peaks
       there and its switch is checked at the top level by one peak at most.
       The unit runs ``tb_cfr:cfr_switch_s1`` and
       ``tb_cfr:cfr_thresh_change_offsets_s1`` check stage 1 sample by
       sample.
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
       page return after a flush. Of the hand-off properties only one grid
       per stream has a concurrent assertion in simulation.
   * - Cover bins not reached
     - Four of the 75 bins of the test plan are not hit by the CI runs: a late
       symbol at the top level and read-data back-pressure, which no run
       reaches, and relock to a pulse in the same phase or one cycle off the
       old train, which only the frame-long release runs reach
       (``make timing20``). ``dv/cover_unmet.txt`` gives the reason for each,
       and ``make coverage`` lists them.
