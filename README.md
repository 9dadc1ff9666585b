# Touba-LPHY

Touba-LPHY is an LTE low-PHY and digital front end for a four-antenna,
two-carrier small-cell SoC, in two blocks on one 491.52 MHz clock.

- The downlink block `tba_top` fetches each OFDM symbol's frequency-domain
  grid from DDR, runs all eight carrier-antenna streams through one shared
  2048-point IFFT, adds the cyclic prefix with windowing, interpolates to
  122.88 Msps, mixes each carrier to its offset, cancels peaks and drives four
  DAC sample ports.
- The receive block `tba_rx_top` takes four ADC ports, converts each antenna
  down to both carriers, removes the cyclic prefix, runs a forward 2048-point
  FFT and writes each uplink symbol's subcarriers, compressed or as 16-bit I
  and Q, into slot rings in DDR. It also extracts PRACH preambles of formats
  0 to 4. It reuses the downlink block's NCO, half-band kernel, FFT, page
  pool, allocator, AXI4-Lite slave, counter bank, meters and compression
  rule.

This is version 1.0 of the downlink block. The `VERSION` register (offset 0x004)
resets to 0x00010000, the value of `TBA_BLOCK_VERSION` in
`include/tba_regs.h`.

```
  AXI4-Lite --> tba_regs ---- frame bank, commands, counters ---- tba_timer <-- i_frame_pulse
                                                                     | symbol records
  AXI4 <==> tba_dma ==> tba_grid ==> tba_fft ==> page pool ==> tba_cpw --> tba_duc --> tba_mix --> tba_cfr --> tba_dac --> 4 DAC ports
               ^           ^            ^           ^             ^
               +-----------+----------- tba_sched --+-------------+
```

The receive block:

```
                                   +--> tba_prach_occ, tba_prach (PRACH NCO, decimation, capture) --+
                                   |                                                                 v
  4 ADC ports --> tba_adc --> tba_ddc --> tba_rxwin --> rx page pool <--> tba_rxfft --> tba_rxpack --> tba_rxdma ==> AXI4 write
                     ^                        ^             ^                              |
  i_frame_pulse --> tba_rx_timer -- records --+    tba_rxsched (job queues, allocator) <--+ page frees
  AXI4-Lite --> tba_rx_regs (frame bank, rings, counters, meters, interrupt)
```

## Features

- Two LTE carriers of 6 to 100 resource blocks, four antennas, FDD and TDD
  with special subframes, normal and extended cyclic prefix per subframe.
- Descriptor rings in DDR, one per carrier, read by an AXI4 128-bit master with
  eight reads in flight, status write-back, deadlines, abort and restart.
- Grid store with block-floating-point compression (one 4-bit exponent and 24
  nine-bit mantissas per resource block).
- One radix-2^2 single-path delay-feedback IFFT at one sample per cycle,
  earliest-deadline scheduling of the eight streams, and a shared pool of 88
  pages of 256 samples.
- Windowing with overlap-add of 0 to 64 samples from a table of 64 taps per
  carrier (a raised cosine or any other shape software loads), ramps at gaps
  and at the end of DwPTS.
- Two time-shared half-band interpolators, one 32-bit NCO per carrier, gains,
  carrier sum and per-antenna delay.
- Two-stage peak cancellation with four pulse generators per stage and
  antenna.
- Four 32-bit IQ DAC ports with power, peak and clip meters.
- AXI4-Lite registers with shadow banks that commit at a frame boundary, an
  interrupt and saturating event counters. The C header is
  `include/tba_regs.h`.

Receive block:

- Four 32-bit IQ ADC ports with cadence check and power, peak and clip
  meters; frame timing locked to the same pulse with its own advance.
- Per carrier a 32-bit NCO, mix-down and two half-band decimators to
  30.72 Msps, per-stream gain.
- FFT windows at a programmable advance into the CP (0 to 127 samples),
  FDD and TDD with one or two UpPTS symbols, normal and extended CP per
  subframe.
- Half-subcarrier rotation and forward FFT on the downlink FFT, with a pool
  of 113 pages shared by symbols and PRACH captures.
- Resource blocks compressed (28 bytes) or as 16-bit I and Q (48 bytes),
  chosen per carrier.
- PRACH formats 0 to 4 with their own NCO, decimation to 1.28 or 7.68 Msps and
  a 1024-point transform, an occasion keeping its settings across a commit.
- AXI4 128-bit write master with a symbol ring and a PRACH ring per carrier,
  fixed antenna blocks in each slot, a header written after the data, and
  checks for full rings, slot size and bus errors. The C header is
  `include/tba_rx_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `tba.f` (downlink block), `tba_rx.f` (receive block), `tba_models.f` (macro simulation models), `tba_sim.f` and `tba_rx_sim.f` (models and block, for simulation) |
| `include/` | C register headers of both blocks |
| `dv/` | unit and top-level testbenches of both blocks, the double-precision models (`dv/model`, `dv/rxmodel`), test runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | constraints and layout settings |
| `doc/` | specifications (`interface.rst`, `rx_interface.rst`), architecture (`architecture.rst`, `rx_architecture.rst`), verification plans, design review, known issues |
| `tools/` | everything that names the simulator, synthesis, layout and equivalence tools; see `tools/README.rst` |
| `scripts/` | storage report, mutant draw and run, constant-table generators |

## Building and testing

The test command, which CI runs, is

```
make ci
```

It runs, in phases that each fill the cores, lint, elab, the model
self-tests and the proofs, then the landing's run lists in both simulators,
the mutants, and last the coverage report:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, waivers in `rtl/lint/verilator.vlt` with their reasons |
| `make elab` | the synthesis tool's design lint: no latch, combinational loop, undriven or multiply driven net |
| `make test` | the model self-tests, then the landing list (the `.tests` file beside each testbench) in the team's simulator and again in Verilator from a random initial state, with coverage counting |
| `make coverage` | line and branch coverage of the RTL over the passing Verilator runs of the landing list, unit and top level, for the downlink block, the receive block and both merged, each against 90 %, and the test plan's covergroup bins |
| `make formal` | SymbiYosys proofs of the page allocator, the scheduler's progress and its hand-off to the CP unit, the receive scheduler's job queues, and the receive write master's order and AXI rules, with a bounded check of its flush drain |
| `make mutants` | the 46 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test, and the four deliberate test bugs of `dv/mutants/test_bugs.tsv` against their tests |

Tests come in two lists. The landing list, which `make ci` runs, holds
every distinct case once. A line marked `@in=` runs in one simulator only,
which is the case for the runs of a frame or more, at most three per block.
The release list adds the `.release` file beside each testbench: the same
cases with their other seeds, the single-change frame-long runs, the 20-frame
timing runs of both blocks and the receive block's other frame-long runs. `make regress`
runs both lists, every line in both simulators, and a release passes it.
`make timing20` runs the four 20-frame and relock runs of the downlink's
release list and `make rx-release` the receive top level's release list, both
in the team's simulator alone.

Before a release, besides `make regress`, `make synth` synthesizes the whole
design and reports its storage, `make equiv-synth-tba_top` proves the
synthesized design equal to its RTL, and `make pnr`, `make equiv` and
`make gatesim` lay out every unit, prove each routed netlist equal to its RTL
and run the synthesized top from an unknown state. Layout runs unit by unit
at full size from `syn/config.mk` and `syn/tba.sdc`.

The machine needs the tools listed in `tools/README.rst`, Python 3 with the
packages of `requirements-dev.txt` (CI installs them), and `FLOW_HOME`
pointing at the OpenROAD flow scripts for the implementation targets.

## Measured results

| Target | Figure | Make target |
|---|---|---|
| Accuracy, CFR bypassed, 100 RBs on both carriers, random QPSK, 16QAM and 64QAM, both CP types | 70.10 to 70.18 dB per antenna in both simulators (at least 60 dB) | `make test` (`tb_top:full_accuracy`) |
| Per-symbol and per-sample error, CFR bypassed, every top-level accuracy run | every symbol above its floor (error power at most 4.1 LSB^2, worst 1.19), largest sample error 4.2 LSB (at most 9.5 LSB) over the CI runs of both simulators | `make test` (`tb_top:*` with `check_accuracy.py`) |
| CFR at an 8 dB threshold | PAPR at 1e-4 8.00 to 8.05 dB (at most 8.5 dB), added EVM 1.26 to 1.54 % per carrier (at most 5 %), both simulators | `make test` (`tb_top:cfr_papr`) |
| Timing over 20 frames at full load, read latency random up to 2 us (current RTL) | FDD with all eight streams sending: 98,410,077 cycles from the lock in both simulators, 2,607 and 2,603 symbols checked per stream on carriers 0 and 1 in the team's simulator (2,603 and 2,621 in Verilator, which draws its own timing), every sample within its bounds (largest error 2.7 LSB), worst symbol 68.70 dB (68.49 dB), all error counters 0. TDD with DwPTS changes: 1,781 and 1,723 symbols per stream, worst symbol 66.66 dB (65.75 dB), all error counters 0 | `make regress`, `make timing20` (`tb_top:full_load20`, `tb_top:frames20`) |
| Storage | 1,071,742 bits (at most 1.1 Mbit) | `make synth` |
| Synthesis of the whole design at the slow corner | 287,206 cells, +45 ps estimated setup slack at 491.52 MHz | `make synth` |
| Synthesized design against RTL (release 1.0 RTL) | proved equal (445 outputs and 8,337 macro pins compared) | `make equiv-synth-tba_top` |
| Unit layouts at both corners (current RTL) | all 12 units routed with no router violation and no negative setup or hold slack at WC and BC | `make pnr` |
| Routed netlists against RTL (current RTL) | all 12 units proved equal | `make equiv` |
| Synthesized top at gate level (release 1.0 RTL) | leaves reset from unknown state with all 13 control outputs known; passes the top-level `smoke` test | `make gatesim`, `make gatesim-top` |
| Line and branch coverage of the RTL (unit and top-level runs of the landing list, each block from its own testbenches) | downlink block 94.4 % of lines (2,786 of 2,950) and 95.5 % of branches (3,492 of 3,658); receive block 94.2 % of lines (3,471 of 3,683) and 94.7 % of branches (3,240 of 3,420); both merged 94.3 % of lines (6,257 of 6,633) and 95.1 % of branches (6,732 of 7,078); at least 90 % each | `make coverage` |
| Cover bins of the test plan | 128 of 131 hit in CI, all 56 of the receive block among them, the other 3 listed with their reasons (a late symbol, which the specification rules out at the top level, and two relock bins reached by the release list) | `make coverage` |
| Proofs | page allocator, scheduler progress and the scheduler's hand-off (order per stream, one grid per stream, nothing lost or handed twice) proved by k-induction; the receive write master's AXI write rules, header order, producer index steps and header error stop proved by induction and its flush drain checked to depth 24 only. The bounded check found a restart from ERROR on a run rise written just before a header error, since fixed (Receive block verification, Write master proof); the receive scheduler's queue bounds, one hand-off per job in push order, PRACH order, flush drops and a drain that ends within 237 cycles not held off by other page returns proved by k-induction with the window and PRACH units' admission rule assumed and checked in simulation (Receive block verification, Scheduler proof) | `make formal` |
| Mutants | of 46 deliberate faults (30 of the downlink, 16 of the receive block), 41 caught by their tests, 3 proved equivalent, 2 waived with their reasons; the 4 deliberate test bugs all caught (three by `tb_top:full_load_short`, the receive window a sample late by `tb_rx_top:smoke`) | `make mutants` |
| Quick relock with CFR on, a pulse inside the relock drain, lock at the earliest pulse | no old sample in the back end at the lock, every port word zero up to the new first gate, both CFR stages equal to the model sample by sample | `make test` (`tb_top:relock_quick`, `relock_quick_bypass`, `relock_quick_max`) |
| Relock and abort stress, three to five locks per run with aborts, held table writes and doorbells | every flush ends, the stream after the last lock passes its accuracy or CFR check, no hang | `make test` (`tb_top:stress_s1` to `stress_s4`) |
| Relock to the old pulse train and to one cycle off it (current RTL) | both pass the accuracy check after the second lock, worst symbol 69.99 dB | `make regress`, `make timing20` (`tb_top:relock_same_phase`, `tb_top:relock_one_off`) |
| CI run time (`.ci/run` on a clean clone with an empty HOME, 8 cores, otherwise idle), both blocks, landing list of 293 lines (289 runs in the team's simulator, 291 in Verilator); the release list adds 67 lines | 16.3 minutes of wall time and 74.5 core-minutes of user and system time (at most 30 minutes and 120 core-minutes) | `make ci` |
| IFFT alone against a double-precision IFFT | at least 74.8 dB on random grids of 6 to 100 RBs | `make test` (`tb_fft:grids_*`) |

Receive block:

| Target | Figure | Make target |
|---|---|---|
| Accuracy, uncompressed, 100 RBs on both carriers, random QPSK, 16QAM and 64QAM, both CP types, ADC at about -10 dBFS | worst symbol per stream 69.48 to 72.29 dB (at least 60 dB), every bin within its derived bound, both simulators | `make test` (`tb_rx_top:full_accuracy`) |
| Compressed RBs | every RB within its bound (largest error 0.91 of the bound), worst symbol per stream 49.3 to 52.1 dB, as the 9-bit mantissas allow | `make test` (`tb_rx_top:comp`) |
| PRACH, formats 0 to 4 | worst repetition per run 64.8 dB (format 0), 64.8 dB (1), 63.8 dB (2), 62.9 dB (3), 65.2 dB (4) (at least 60 dB), preamble found at its sent delay on every antenna | `make test` (`tb_rx_top:prach0` to `prach4`) |
| PRACH ring full, relock during a capture, skipped occasions | no write for a slot that finds its ring full, counter and interrupt, the next slot written with the next sequence number; no slot of a cut occasion and every page back before the new lock; skip counter and no slot for a skipped occasion, the running one checked against the model | `make test` (`tb_rx_top:prach_ring_full`, `prach_relock`, `prach_relock_mid`, `prach_skip`) |
| 20 frames at full load, write latency random up to 2 us with back-pressure and stalls on AW and W, the same frame of samples in every frame | FDD, all eight streams receiving every symbol, format 0 in every subframe of both carriers: 98,436,268 cycles, 2,803 and 2,802 symbols and 200 repetitions checked per stream on carriers 0 and 1, worst symbol per stream 71.95 to 72.77 dB, worst repetition 63.28 to 64.24 dB, preamble found on every antenna, every counter 0, the same in both simulators | `make regress`, `make rx-release` (`tb_rx_top:fdd_full20`) |
| Four frames each of TDD with two UpPTS symbols and format 4, and of formats 2 and 3 on the two carriers, under the same bus | TDD: 320 and 328 symbols and 8 repetitions per stream, worst symbol 49.83 dB on the compressed carrier and 72.13 dB on the other, worst repetition 68.19 dB. Formats 2 and 3: 482 and 522 symbols, 40 and 24 repetitions per stream, worst symbol 72.07 dB, worst repetition 63.11 dB, 4 skipped occasions counted as expected. Every other counter 0, both simulators | `make regress`, `make rx-release` (`tb_rx_top:tdd_uppts_f4`, `prach23_both`) |
| Pool high-water, aligned carriers with write back-pressure | 69 pages in use, exactly the derived figure, 113 pages | `make test` (`tb_rx_top:pool_high`) |
| Pool at the derived worst case: aligned carriers, format 2 finishing on all eight streams just after the symbol windows, write channel stopped 2 us in each job, FFT_ADV rising by 127 at that frame start | 113 pages in use of 113 (derived need 113, margin 0), 4,386 cycles after the windows end, no window or capture lost, every slot checked against the model | `make test` (`tb_rx_top:pool_worst`) |
| PRACH tail rule: a PRACH job ready in the sample before a window's tail, and at the first, a middle and the last sample of the tail | no PRACH job started in a tail or ahead of a symbol job; jobs started 13 and 9 cycles before a tail, held from tail samples 0.9, 4.9, 132.1 and 262.5, started as soon as the window's symbol jobs had gone, both simulators | `make test` (`tb_rx_top:prach_tail_before`, `prach_tail_edge`, `prach_tail_first`, `prach_tail_mid`, `prach_tail_last`) |
| Ring stop, placement and CLEAR | a ring stopped with a slot in progress reads STOPPING until that slot is published, then STOPPED, and writes nothing; placement writes ignored while running; SLOTS stored as 2 and 1,024 at its limits; CLEAR gives PROD 0, CONS 0 and RING_ERR_SLOT 0 with the sequence number kept, and the first slot after the restart is slot 0 | `make test` (`tb_rx_top:ring_stop`) |
| ADC meters through the register map | peak and clip count of every antenna since a clear within the driven samples' bounds, power equal to the sum over one window of 256 driven samples, clip level and window taken by the lock's commit | `make test` (`tb_rx_top:meters`) |
| Saturation status | only the saturating symbol's antenna is marked, in one symbol of one stream, in four symbols of aligned carriers with neighbours of both carriers back to back in the FFT, before PRACH jobs, and from the first FFT stages on | `make test` (`tb_rx_top:sat_one`, `sat_neighbours`, `sat_prach`, `sat_early`) |
| Storage | 1,097,202 bits (budget 1.1 Mbit), of which the pool's 113 pages hold 925,696; the report lists every unit | `make synth` |
| Synthesis at the slow corner | 324,761 cells, +6 ps estimated setup slack at 491.52 MHz | `make synth` |
| Unit layouts at both corners (current RTL) | all 12 units (the eleven units and the 113-page pool) routed with no router violation, both delays on every port, and no negative setup or hold slack at WC and BC; no fixed die and no RTL change needed | `make pnr-rx` |
| Routed netlists against RTL (current RTL) | all 12 units proved equal | `make equiv-rx` |

Rows marked release 1.0 RTL were measured before the downlink modules
`tba_dac`, `tba_regs_cnt`, `tba_grid_comp`, `tba_pool` and `tba_fft` came to
share their logic with the receive block. Those changes keep the downlink's
behaviour, as its unit and top-level runs show. The whole release list with
the 20-frame runs passed in both simulators, once on the RTL of the run list
split (`make regress`: 346 lines, 692 runs, 38.9 minutes of wall time and
136.6 core-minutes on 8 cores) and again on the current RTL (360 lines, 720
runs, run in two parts, the receive block's testbenches and the downlink's).
The layout, equivalence and gate-level runs were not repeated on them.

Open items are listed in `doc/known_issues.rst`.
