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
   * - CFR samples in flight at a quick relock
     - A relock whose new pulse locks within about 200 cycles, with CFR on,
       meets old-frame samples still in the CFR stages. The lock clears the
       per-antenna marker flags, so a peak just before the lock can take its
       excess from the new threshold and its pulse from the latest bank, and
       with ADVANCE within about 45 cycles of ADVANCE_MAX the first commit
       after the lock loads the bank that an old pulse still reads (the
       bank assertion of ``tba_cfr`` fires). Only the last samples of the old
       frame, which drain after the relock, are affected. Found by reading
       the specification (design review row T2). No test reaches it yet and
       the design is not changed in this release.
   * - Window overlap across a change of table or W
     - The first symbol of a frame applies the old frame's table, read with
       the new W, to its predecessor's suffix. Where the table or W changes,
       the overlap weights need not sum to 1: from a 32-tap to a 64-tap
       raised cosine the old suffix is cut for the first 32 samples and the
       sum reaches 1.54 a little later, where full-scale samples saturate
       (design review row T1). The specification states the rule and what
       software should keep.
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
       order only with an 8-bit time. Hand-off order per stream and one grid
       per stream are checked by simulation assertions only.
   * - Cover bins not reached
     - Four of the 75 bins of the test plan are not hit by the CI runs: a late
       symbol at the top level and read-data back-pressure, which no run
       reaches, and relock to a pulse in the same phase or one cycle off the
       old train, which only the frame-long release runs reach
       (``make timing20``). ``dv/cover_unmet.txt`` gives the reason for each,
       and ``make coverage`` lists them.
