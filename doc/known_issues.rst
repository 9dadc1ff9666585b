Known issues
============

Each line is a missed target, a failing test that stays in the suite, or a
feature not yet built, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 20-frame timing run, partial observation
     - ``make timing20`` passes over 20 frames, but a symbol's first sample
       can be checked to the cycle only where it follows a gap (495 such
       starts in the run). Symbols inside a contiguous run are checked by
       exact zeros outside the gates, energy inside them and the counters, so
       a shift of one such symbol by a few cycles would go unseen there.
   * - ``tba_cpw`` hold at the unit layout
     - ``make pnr-tba_cpw`` misses hold after two attempts: best figures
       -169.3 ps at the slow corner and -86.5 ps at the fast corner. The
       2,048-bit window table loads straight from the ``i_cfg`` port, and
       with a 50 ps minimum input delay against a 240 ps clock tree about
       5,400 endpoints need hold buffers, which hit the repair limit. At the
       top level the same bus comes from the register file's flops on the
       same clock tree. The other eleven units meet setup and hold at both
       corners.
   * - Whole-design layout
     - The layout runs unit by unit. No layout of the whole block at once has
       been made.
   * - Gate-level tests
     - Only the reset test and the top-level smoke run have been run on the
       synthesized netlist. No routed netlist has been simulated.
   * - Storage margin
     - ``make synth`` counts 1,071,720 bits against the limit of 1,100,000.
       The flip-flops are about 31,000 more than planned, so the margin is
       28,280 bits.
   * - CFR pulse table switch
     - The pulse table is captured at antenna 0's frame marker entering
       stage 1, so stage 2 and antennas with other delays switch tables up to
       about 100 samples away from their own frame start.
   * - Accuracy at low signal level
     - The error floor of the chain is about -78.5 dBFS. The 60 dB target
       holds at the tested levels (about -8 dBFS rms), but below about
       -18.5 dBFS rms it would be missed.
   * - Scheduler proofs with a cut-down environment
     - The progress proof leaves the hand-off, the page allocator and, except
       in its ``order`` task, the deadline-order choice free, and proves the
       order only with an 8-bit time. Hand-off order per stream and one grid
       per stream are checked by simulation assertions only.
   * - Duplicated filter structure
     - The second half-band filter in ``tba_duc`` repeats the pre-adder,
       multiplier and adder-tree structure of ``tba_duc_hb1`` with another
       number of taps instead of sharing one parameterized kernel.
   * - Cover bins not reached
     - Four of the 75 bins of the test plan are not hit by the CI runs: a late
       symbol at the top level and read-data back-pressure, which no run
       reaches, and relock to a pulse in the same phase or one cycle off the
       old train, which only the frame-long release runs reach.
       ``dv/cover_unmet.txt`` gives the reason for each, and
       ``make coverage`` lists them.
   * - Line coverage of the RTL below target
     - Merged over the unit and top-level runs, the coverage tool counts
       83.8 % of the RTL's lines (2,674 of 3,191) and 92.9 % of its branches
       (3,401 of 3,662). It counts each parameter set of a module in each
       testbench apart, so a line that one testbench reaches does not cover
       the same line under another. The largest gaps are in ``tba_ram_sp``
       (69 of 433 lines), ``tba_fft_bf`` (266 of 342), ``tba_dma_ring``
       (203 of 240) and ``tba_regs`` (274 of 308). ``make coverage`` fails
       on the line figure until tests reach these lines or each unreachable
       one is excluded in ``rtl/lint/coverage.vlt`` with its reason.

