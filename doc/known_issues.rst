Known issues
============

Each line is a missed target, a failing test that stays in the suite, or a
feature not yet built, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``win_change`` and ``win_table`` fail until the window switch change
     - The checks follow the window switch rule of the merged design: the
       first symbol of a new frame applies the old frame's falling window to
       its predecessor's suffix, and the old frame's last symbol stays on the
       old table. The current ``tba_cpw`` applies the new table to both
       windows from sample 0 of the frame, so the first symbol of frame 1
       misses its per-symbol floor by about 40 dB (errors up to 4,500 LSB).
       Checked against the current rule, both captures pass at 69.6 dB.
   * - ``cfr_switch`` fails until the CFR switch change
     - The check follows the switch rule of the merged design: each stage of
       each antenna takes threshold, bypass, pulse and length at its own
       frame marker, and a peak takes its whole pulse from the settings in
       force at its own sample. On the current ``tba_cfr`` the samples up to
       40 before the frame start of antennas 0, 2 and 3 differ from the
       model by up to 490 LSB, where pulses of peaks just before the
       boundary reach past it. Away from the boundary the largest difference
       is 4.5 LSB.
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

