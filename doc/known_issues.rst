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
   * - CI wall time at the half-hour aim
     - The last full ``make ci`` (``.ci/run`` on a clean clone with an empty
       HOME) took 31.6 minutes on 8 cores, against the aim of 30, while the
       20-frame timing runs and the gate-level top-level run of the release
       shared the machine for most of it. The runner now starts each
       testbench's runs as soon as its own model is built, and the page census
       assertion runs in linear time, which brought a frame-long Verilator
       run from 9 to 12 minutes down to about 6. A run on an otherwise idle
       machine was not made, so the aim is not shown to be met. Fifteen
       frame-long top-level runs in the instrumented Verilator model remain
       the long pole.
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
