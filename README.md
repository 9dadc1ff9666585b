# Touba-LPHY

Touba-LPHY is an LTE low-PHY and digital front end for a four-antenna,
two-carrier small-cell SoC, in two blocks on one 491.52 MHz clock. The
downlink block comes in two builds.

- The downlink block `tba_top` fetches each OFDM symbol's frequency-domain
  grid from DDR, runs all eight carrier-antenna streams through one shared
  2048-point IFFT, adds the cyclic prefix with windowing, interpolates to
  122.88 Msps, mixes each carrier to its offset, cancels peaks and drives four
  DAC sample ports.
- The downlink block's fronthaul build `tba_fh_top` takes each symbol's grid
  from a split 7.1 fronthaul stream instead (eCPRI IQ data messages with the
  O-RAN U-plane layout, on a 64-bit AXI4-Stream port of its own clock), and
  is otherwise the same block: both builds instantiate one core,
  `tba_dl_core`, with every unit from the register file to the DAC ports.
- The receive block `tba_rx_top` takes four ADC ports, converts each antenna
  down to both carriers, removes the cyclic prefix, runs a forward 2048-point
  FFT and writes each uplink symbol's subcarriers, compressed or as 16-bit I
  and Q, into slot rings in DDR. It also extracts PRACH preambles of formats
  0 to 4. It reuses the downlink block's NCO, half-band kernel, FFT, page
  pool, allocator, AXI4-Lite slave, counter bank, meters and compression
  rule.

This is release 1.1 of both blocks. The fronthaul build is on main with its
unit and top-level tests but has not been signed off as a release yet (see
`doc/known_issues.rst`). Each block's `VERSION` register (offset
0x004), in both downlink builds, resets to 0x00010001, major 1 in bits 31 to 16 and minor 1 in bits 15
to 0, the value of `TBA_BLOCK_VERSION` in `include/tba_regs.h` and of
`TBA_RX_BLOCK_VERSION` in `include/tba_rx_regs.h`.

```
  AXI4-Lite --> tba_regs ---- frame bank, commands, counters ---- tba_timer <-- i_frame_pulse
                   | page port 0x100-0x17F                           | symbol records
                tba_dma_regs (rings)                                 v
  AXI4 <==> tba_dma ==> tba_grid ==> tba_fft ==> page pool ==> tba_cpw --> tba_duc --> tba_mix --> tba_cfr --> tba_dac --> 4 DAC ports
               ^           ^            ^           ^             ^
               +-----------+----------- tba_sched --+-------------+
               tba_top = tba_dma + tba_dma_regs + tba_dl_core (every other unit)
```

The fronthaul build replaces the DMA and its ring registers:

```
  i_fh_clk domain           |  i_clk domain
  AXI4-Stream 64 bit ==> tba_fh_cdc ==> tba_fh_parse ==> tba_fh_prb ==> tba_grid write port (core)
                            |                |  verdicts      |  claims
                            |           tba_fh_sym <==> tba_sched, tba_grid (slot frees, written-RB masks)
  page port 0x100-0x17F --> tba_fh_regs (settings, eAxC table, 14 counters)
  tba_fh_top = fronthaul ingress + tba_dl_core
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

Fronthaul build of the downlink block (`tba_fh_top`):

- A 64-bit AXI4-Stream receive port without TREADY on its own clock of up to
  402.84 MHz (10 and 25 Gb/s Ethernet), crossing to the core clock through a
  32-entry FIFO with start-of-frame and cut marks, each reset of the two
  sides alone or together.
- eCPRI IQ data messages with the O-RAN U-plane layout: destination MAC and
  VLAN filters, an eAxC table of eight entries under a mask, sections with
  or without udCompHdr, 9-bit block floating point (exponent 0 to 7, exact
  into the grid store) or 16-bit PRBs, frames of 60 to 9,216 bytes.
- Each stream's grid slot bound to one symbol at a time, PRBs written as they
  arrive and marked written only when their frame ends good, grid done as
  soon as a symbol is complete, a seal 21,600 cycles before the symbol with
  the missing RBs read as zero, and a reception window of 13,558 cycles
  derived from the schedule.
- Fourteen saturating counters (received, on time, early, late, not
  transmitted, corrupt, filtered, unknown eAxC, unsupported, format,
  sequence, duplicate, missing, overflow) and interrupts for missing symbols
  and overflow, on a register page at the ring registers' offsets. `ID`
  bits [7:0] tell the builds apart.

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
| `rtl/` | SystemVerilog RTL, file lists `tba.f` (downlink block, DMA build), `tba_fh.f` (downlink block, fronthaul build), `tba_fh_ingress.f` (the fronthaul ingress units alone), `tba_rx.f` (receive block), `tba_models.f` (macro simulation models), `tba_sim.f`, `tba_fh_sim.f` and `tba_rx_sim.f` (models and block, for simulation) |
| `include/` | C register headers of both blocks |
| `dv/` | unit and top-level testbenches of both blocks and of the fronthaul build (`dv/fhtop`, `dv/unit/fh*`), the double-precision models (`dv/model`, `dv/rxmodel`), test runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | constraints and layout settings |
| `doc/` | specifications (`interface.rst`, `fh_interface.rst`, `rx_interface.rst`), architecture (`architecture.rst`, `fh_architecture.rst`, `rx_architecture.rst`), implementation notes, verification plans (`verification.rst`, `fh_verification.rst`, `rx_verification.rst`), design review, known issues |
| `tools/` | everything that names the simulator, synthesis, layout and equivalence tools; see `tools/README.rst` |
| `scripts/` | storage and coverage reports, receive pool need, mutant draw and run, filter design and constant-table generators |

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
| `make lint` | Verilator `-Wall` and slang on each block and build, waivers in `rtl/lint/verilator.vlt` with their reasons |
| `make elab` | the synthesis tool's design lint: no latch, combinational loop, undriven or multiply driven net |
| `make test` | the model self-tests, then the landing list (the `.tests` file beside each testbench) in the team's simulator and again in Verilator from a random initial state, with coverage counting |
| `make coverage` | line and branch coverage of the RTL over the passing Verilator runs of the landing list, unit and top level, for the downlink block's DMA build, its fronthaul build, the receive block and all merged, each against 90 %, and the test plan's covergroup bins |
| `make formal` | SymbiYosys proofs of the page allocator, the scheduler's progress and its hand-off to the CP unit, the receive scheduler's job queues, and the receive write master's order and AXI rules, with a bounded check of its flush drain, and bounded checks of the fronthaul stream FIFO and symbol unit |
| `make mutants` | the 58 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test, and the four deliberate test bugs of `dv/mutants/test_bugs.tsv` against their tests |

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

CI runs the lists lean (`RUN_FLAGS=--lean`). A passing run keeps its logs,
its coverage data and its small result files, and each Verilator model keeps
only its binary, so the stimulus, captures, objects and precompiled headers
go as soon as they are used. Every log keeps the first 4 MB and the last
1 MB of its output, and the simulator ends a failing run at its 50th error.
A failing run keeps every file. `make test` and `make regress` keep
everything.

Before a release, besides `make regress`, `make synth` synthesizes both
blocks, the downlink block in both builds, and reports their storage,
`make equiv-synth-tba_top`, `make equiv-synth-tba_fh_top` and
`make equiv-synth-tba_rx_top` prove each synthesized block equal to its RTL,
`make pnr` and `make equiv` lay out every unit of both blocks and prove each
routed netlist equal to its RTL (`make pnr-rx` and `make equiv-rx` for the
receive block's units alone, `make pnr-fh` and `make equiv-fh` for the
fronthaul ingress's five units), and `make gatesim`, `make gatesim-top`,
`make gatesim-fh`, `make gatesim-fh-top`, `make gatesim-rx` and
`make gatesim-rx-top` run each synthesized block from an unknown state
through reset (the fronthaul build through each of its two resets alone as
well) and through its top-level `smoke` run. Layout
runs unit by unit at full size from `syn/config.mk` and `syn/tba.sdc`. The
receive block splits into its eleven units and its page pool, which
`tba_rx_pool` builds at the block's 113 pages, and only the top level's glue
(the busy flags and the multiplexer of the pool's write port) stays outside
them.

The machine needs the tools listed in `tools/README.rst`, Python 3 with the
packages of `requirements-dev.txt` (CI installs them), and `FLOW_HOME`
pointing at the OpenROAD flow scripts for the implementation targets.

## Measured results

Unless a row says otherwise, the figures were measured on the release 1.1
RTL, commit 607d666 ("Receive ring: the slot-size limit compared as a signed
number ..."), and the downlink rows of the DMA build hold for it. The
fronthaul build's commits after the release move the downlink block's
shared units into `tba_dl_core`, the ring registers into `tba_dma_regs` and
add the grid store's written-RB mask (commit 7f9f430, proved equal to the
old `tba_regs` and `tba_grid` with the mask tied to ones); the rows marked
7f9f430 were measured on that RTL, and the downlink rows of other figures
were not run again on it. The fronthaul build's table gives its own
commits. Other later commits change the testbenches, the proofs, the test
scripts, the simulation command's error limit and documents only. Rows marked 928d228 were measured on that commit, whose RTL differs
from the release only in the two VERSION constants (read by `tba_regs` and
`tba_rx_regs`, both laid out again on the release RTL), in the receive
write master and PRACH capture (both laid out again, see the implementation
notes), and in the receive pool wrapper `tba_rx_pool`, which came after it.
The pool unit was laid out on the RTL of commit 7bff076, which adds the
wrapper, and the release keeps that RTL.

Downlink block:

| Target | Figure | Make target |
|---|---|---|
| Accuracy, CFR bypassed, 100 RBs on both carriers, random QPSK, 16QAM and 64QAM, both CP types | 70.10 to 70.18 dB per antenna in both simulators (at least 60 dB) | `make test` (`tb_top:full_accuracy`) |
| Per-symbol and per-sample error, CFR bypassed, every top-level accuracy run | every symbol above its floor (error power at most 4.1 LSB^2, worst 1.19), largest sample error 4.2 LSB (at most 9.5 LSB) over the CI runs of both simulators | `make test` (`tb_top:*` with `check_accuracy.py`) |
| CFR at an 8 dB threshold | PAPR at 1e-4 8.00 to 8.05 dB (at most 8.5 dB), added EVM 1.26 to 1.54 % per carrier (at most 5 %), both simulators | `make test` (`tb_top:cfr_papr`) |
| Timing over 20 frames at full load, read latency random up to 2 us (928d228, and again on the release RTL with the same figures) | FDD with all eight streams sending: 98,411,019 cycles from the lock, 2,607 and 2,603 symbols checked per stream on carriers 0 and 1, worst symbol 68.70 dB, largest sample error 3.7 LSB (at most 9.5 LSB), all 13 error counters 0. TDD with DwPTS changes: 98,410,765 cycles, 1,781 and 1,723 symbols per stream, worst symbol 66.66 dB, largest sample error 4.0 LSB, all counters 0. Both in the team's simulator | `make timing20` (`tb_top:full_load20`, `tb_top:frames20`) |
| Relock to the old pulse train and to one cycle off it (928d228, and again on the release RTL with the same figures) | both pass the accuracy check after the second lock, worst symbol 70.19 and 69.99 dB | `make timing20` (`tb_top:relock_same_phase`, `tb_top:relock_one_off`) |
| Quick relock with CFR on, a pulse inside the relock drain, lock at the earliest pulse | no old sample in the back end at the lock, every port word zero up to the new first gate, both CFR stages equal to the model sample by sample | `make test` (`tb_top:relock_quick`, `relock_quick_bypass`, `relock_quick_max`) |
| Relock and abort stress, three to five locks per run with aborts, held table writes and doorbells | every flush ends, the stream after the last lock passes its accuracy or CFR check, no hang | `make test` (`tb_top:stress_s1`, `stress_s2`), `make regress` (`tb_top:stress_s3`, `stress_s4`) |
| IFFT alone against a double-precision IFFT | at least 74.8 dB on random grids of 6 to 100 RBs | `make test` (`tb_fft:grids_s1`), `make regress` (`tb_fft:grids_s2`, `grids_s3`) |
| Register map against the register tables | reset value of every register and table word, VERSION 0x00010001, reserved bits, strobes, SLVERR and no change on read-only and unmapped words, ADVANCE clamp, commit edge, lock-time registers and table writes around a commit; no fault found | `make test` (`tb_top:regmap`, `regmap_commit`) |
| Storage | 1,071,742 bits (at most 1.1 Mbit) | `make synth` |
| Synthesis at the slow corner | 286,246 cells, 71,102 flip-flops, +10 ps estimated setup slack at 491.52 MHz | `make synth` |
| Synthesized block against RTL | proved equal (118 macros compared at their pins) | `make equiv-synth-tba_top` |
| Unit layouts at both corners, 50 ps hold uncertainty (5bab6d2; `tba_sched`, `tba_cfr` and `tba_dma_regs` on b29adb3, the RTL of this landing) | all 13 units routed with no router violation, both delays on every port, and no negative setup or hold slack at WC and BC; least margins +87.69 ps WC setup (`tba_dma`) and +4.07 ps BC hold (`tba_fft`); hold repair adds 284 to 33,440 delay cells a unit (implementation notes) | `make pnr` (the downlink's 13 of its 30 units) |
| Routed netlists against RTL (as the layouts) | all 13 units proved equal | `make equiv` (the downlink's 13 of its 30 units) |
| Synthesized block at gate level (release RTL, and again on b29adb3 with the same figures) | leaves reset from unknown state with all 13 control outputs known; passes `tb_top:smoke` with its accuracy check (600,656 cycles, 70.20 to 70.22 dB) | `make gatesim`, `make gatesim-top` |
| Storage and synthesis on the core split (7f9f430) | 1,071,806 bits (64 flip-flops more than the release), 284,352 cells, 71,166 flip-flops, +8 ps estimated setup slack | `make synth` |
| Synthesized block against RTL (7f9f430) | proved equal (118 macros compared at their pins) | `make equiv-synth-tba_top` |
| Units the core split changed or added (7f9f430) | `tba_regs` (21,804 cells, +351 / +52 ps setup / hold at WC, +575 / +16 at BC), `tba_dma_regs` (590 cells, +373 / +23, +586 / +23) and `tba_grid` (9,913 cells, +439 / +47, +621 / +17) routed with no router violation, both delays on every port, and each routed netlist proved equal to its RTL | `make pnr-tba_regs`, `pnr-tba_dma_regs`, `pnr-tba_grid` and their `equiv-` targets |
| Storage and synthesis on this landing's RTL (b29adb3) | 1,075,111 bits (at most 1.1 Mbit), 293,716 cells, 74,471 flip-flops, +27 ps estimated setup slack | `make synth` |
| Synthesized block against RTL (b29adb3) | proved equal | `make equiv-synth-tba_top` |
| Ring stops and relock flushes (this landing) | a ring stopped by its enable or by an abort during a grid burst counts nothing; an abort pulse on an idle ring stops nothing and the symbols it left open are served; no hand-off, symbol request or start of the old lock after a relock flush, the new symbol 1 in its own slot, no job table overflow under random aborts around a relock, and every flush with idle rings ends at r + 1,027; all in both simulators | `make test` (`tb_top:stop_by_enable`, `stop_by_abort`, `abort_idle_ring`, `flush_abort_grid`, `flush_abort_runs`, `flush_idle_ring`, `reset_on_cadence`) |

Fronthaul build of the downlink block (`tba_fh_top`). Rows marked fbb9e1c
were measured on that RTL, whose symbol unit later lost an unreachable
deferred completion and took its completion test as an AND of terms
(f1f8698); the other rows on the RTL of the landing.

| Target | Figure | Make target |
|---|---|---|
| Accuracy, CFR bypassed, 100 RBs on both carriers at -7.68 and +7.68 MHz, random QPSK, 16QAM and 64QAM, both CP types, BFP and uncompressed sections mixed | 69.61 to 69.67 dB per antenna in both simulators (at least 60 dB), largest sample error 3.9 LSB | `make test` (`tb_fh_top:full_accuracy`) |
| Timing over 20 frames of FDD at full load: all eight streams at 100 RBs, every frame sent at a random time in its window, frames of up to 1,500 and up to 9,000 bytes, BFP and uncompressed sections mixed, 390.625 MHz with line-rate bursts | 98,410,077 cycles, 38,559 frames all on time and every other counter 0, 2,575 and 2,588 symbols checked per stream on carriers 0 and 1 with every first sample at its programmed cycle, worst symbol 68.74 dB, largest sample error 4.0 LSB (at most 9.5 LSB), 69.05 to 69.37 dB per antenna, in the team's simulator | `make regress` (`tb_fh_top:full_load20`) |
| RB count change at a commit and frameId from 255 to 0, one frame at full load | 5,021,277 cycles, 1,916 frames all on time and every other counter 0, 132 and 129 symbols per stream checked against the model, in the team's simulator | `make regress` (`tb_fh_top:rb_change_wrap`) |
| Four frames of TDD with DwPTS changes, full load, 390.625 MHz, random send times in the window | 19.8 M cycles, 3,847 frames all on time and every other counter 0, 263 and 258 symbols checked per stream on carriers 0 and 1, worst symbol 67.59 dB, largest sample error 3.7 LSB, in the team's simulator | `make regress` (`tb_fh_top:tdd_dwpts4`) |
| Four frames at 156.25 MHz with compressed sections, full load | 19.8 M cycles, 6,867 frames all on time and every other counter 0, 520 and 518 symbols per stream, worst symbol 68.58 dB, largest sample error 3.7 LSB, in the team's simulator | `make regress` (`tb_fh_top:slow_bfp4`) |
| Reception window and FIFO (specification) | a frame is on time when all its beats reach the port from 35,867 to 22,309 cycles before its symbol's first DAC sample (13,558 cycles, 27.6 us); the seal at 21,600 cycles before the symbol's output start; a FIFO of 32 entries; minimum frames at 402.84 MHz take 12 core cycles each against 12.2 of arrival, with a largest backlog of 1 entry, and 8 entries with planted verdict and output stalls (`tb_fh_chain:rate_402`, `tb_fh_parse:rate_402_stall`) | `doc/fh_interface.rst` |
| Outcome table, every row at the top level, each checked against the model with its counter and the DAC samples | corrupt, filtered, unsupported, unknown eAxC, format and not transmitted (`err_frame`), section faults (`err_section`), early, late, sequence, duplicate and missing with interrupt bit 15 (`err_time`), overflow with interrupt bit 16 (`overflow`), ingress disabled and a relock in mid-frame (`disable`), a frame cut by its seal at 156.25 and 390.625 MHz (`seal_cut`), each reset alone in mid-frame with a frame in the first stream cycle after it dropped and uncounted (`resets`), carrier 1 brought up while carrier 0 runs (`bringup`), TDD with DwPTS and extended CP (`tdd_ext`), a unit that sends only scheduled PRBs (`sched_only`), the register page (`regmap`); all pass in both simulators | `make test` (`tb_fh_top:*`) |
| Unit layouts at both corners, 50 ps hold uncertainty (5bab6d2; `tba_fh_parse`, `tba_fh_prb` and `tba_fh_sym` on b29adb3) | all five units routed with no router violation, both delays on every port, and no negative setup or hold slack at WC and BC on either clock; least margins +189.18 ps WC setup (`tba_fh_sym`) and +6.12 ps BC hold (`tba_fh_cdc`); the crossing paths were not measured again against their 2,034 ps bound | `make pnr-fh` |
| Routed netlists against RTL (as the layouts) | all five equal; `tba_fh_cdc`'s check, with two clocks, does not look for glitches on clocks and resets | `make equiv-fh` |
| Storage and synthesis (b29adb3) | 1,078,692 bits (at most 1.1 Mbit), 306,524 cells, 78,052 flip-flops, +8 ps estimated setup slack at 491.52 MHz | `make synth` |
| Synthesized build against RTL (b29adb3) | proved equal (two clocks as above) | `make equiv-synth-tba_fh_top` |
| Minimum frames back to back (this landing) | 800 one-PRB frames of 60 bytes per symbol at the minimum gap, symbols 0 to 13 of both carriers at 100 RBs, at 390.625 and 402.84 MHz, and frames of 2 to 4 PRBs at 390.625 MHz: no overflow, every frame on time, every other counter 0, every symbol against the model, in both simulators | `make test` (`tb_fh_top:min_frames*`) |
| Synthesized build at gate level (b29adb3) | all 7 control outputs known over 2,488 cycles from unknown state through both resets and each reset alone; passes `tb_fh_top:smoke` with its model and accuracy checks (200,820 cycles, 87 frames, 69.96 to 70.00 dB on the three antennas with signal) | `make gatesim-fh`, `make gatesim-fh-top` |
| Proofs | stream FIFO at 4 entries, both resets, the core clock the faster: order, exactly once, room and fill, whole frames, both sides running within 8 cycles of each clock, bounded at depth 30; symbol unit at full size: grants only to an on-time frame of the bound symbol before its seal, done, error or zero, written bits only from a good END, masks stable under a reading job, bounded at depth 14 (first commits at step 13). Three faults found and fixed in the units on the way | `make formal` (`fh_cdc`, `fh_sym`) |
| Mutants of the fronthaul units | 12 rows (M48 to M51, M53 to M60): 10 caught by their unit runs, M50 and M54 proved equivalent | `make mutants` |

Receive block:

| Target | Figure | Make target |
|---|---|---|
| Accuracy, uncompressed, 100 RBs on both carriers, random QPSK, 16QAM and 64QAM, both CP types, ADC at about -10 dBFS | worst symbol per stream 69.48 to 72.29 dB (at least 60 dB), every bin within its derived bound, both simulators | `make test` (`tb_rx_top:full_accuracy`) |
| Compressed RBs | every RB within its bound (largest error 0.91 of the bound), worst symbol per stream 49.3 to 52.1 dB, as the 9-bit mantissas allow | `make test` (`tb_rx_top:comp`) |
| PRACH, formats 0 to 4 | worst repetition per run 64.8 dB (format 0), 64.8 dB (1), 63.8 dB (2), 62.9 dB (3), 65.2 dB (4) (at least 60 dB), preamble found at its sent delay on every antenna | `make test` (`tb_rx_top:prach0` to `prach4`) |
| PRACH job push after the last sequence sample | at most 3,356 cycles for formats 0 to 3 (at most 3,600) and 269 to 270 for format 4 (at most 270) over the runs measured; the bound is checked in every `tb_prach` and `tb_rx_top` run of both simulators | `make test` (`tb_prach:*`, every `tb_rx_top` PRACH run) |
| 20 frames at full load, write latency random up to 2 us with back-pressure and stalls on AW and W, the same frame of samples in every frame | FDD, all eight streams receiving every symbol, format 0 in every subframe of both carriers: 98,436,446 cycles (98,436,468 in Verilator), 2,803 and 2,802 symbols and 200 repetitions checked per stream on carriers 0 and 1, worst symbol per stream 71.95 to 72.77 dB, worst repetition 63.28 to 64.24 dB, preamble found on every antenna, every counter 0, fewest free pages 15 of 113, the same in both simulators | `make regress`, `make rx-release` (`tb_rx_top:fdd_full20`) |
| Four frames each of TDD with two UpPTS symbols and format 4, and of formats 2 and 3 on the two carriers, under the same bus | TDD: 320 and 328 symbols and 8 repetitions per stream, worst symbol 49.83 dB on the compressed carrier and 72.13 dB on the other, worst repetition 68.19 dB. Formats 2 and 3: 482 and 522 symbols, 40 and 24 repetitions per stream, worst symbol 72.07 dB, worst repetition 63.11 dB, 4 skipped occasions counted as expected. Every other counter 0, both simulators | `make regress`, `make rx-release` (`tb_rx_top:tdd_uppts_f4`, `prach23_both`) |
| PRACH ring full, relock during a capture, skipped occasions | no write for a slot that finds its ring full, counter and interrupt, the next slot written with the next sequence number; no slot of a cut occasion and every page back before the new lock; skip counter and no slot for a skipped occasion, the running one checked against the model | `make test` (`tb_rx_top:prach_ring_full`, `prach_relock`, `prach_relock_mid`, `prach_skip`) |
| Pool high-water, aligned carriers with write back-pressure | 69 pages in use, exactly the derived figure, 113 pages | `make test` (`tb_rx_top:pool_high`) |
| Pool at the derived worst case: aligned carriers, format 2 finishing on all eight streams just after the symbol windows, write channel stopped 2 us in each job, FFT_ADV rising by 127 at that frame start | 113 pages in use of 113 (derived need 113, margin 0), 4,386 cycles after the windows end, no window or capture lost, every slot checked against the model | `make test` (`tb_rx_top:pool_worst`) |
| PRACH tail rule | no PRACH job started in a tail or ahead of a symbol job; jobs started 13 and 9 cycles before a tail, held from tail samples 0.94, 4.9, 132.1 and 262.5, started as soon as the window's symbol jobs had gone; with the hold planted at 0, 1, 100, 258 to 263, 265 or 270 samples instead of 264 a run fails, both simulators | `make test` (`tb_rx_top:prach_tail_edge`, `prach_tail_before`, `prach_tail_first`, `prach_tail_mid`, `prach_tail_last`) |
| Ring stop, placement and CLEAR | a ring stopped with a slot in progress reads STOPPING until that slot is published, then STOPPED, and writes nothing; placement writes ignored while running; SLOTS stored as 2 and 1,024 at its limits; CLEAR gives PROD 0, CONS 0 and RING_ERR_SLOT 0 with the sequence number kept, and the first slot after the restart is slot 0 | `make test` (`tb_rx_top:ring_stop`) |
| Slot size | slots refused with a slot-size event when the data does not fit the block stride or the slot stride, a slot stride below three block strides included | `make test` (`tb_rxdma:size`, `tb_rx_top:reconfig_small`, `prach_size`) |
| ADC meters through the register map | peak and clip count of every antenna since a clear within the driven samples' bounds, power equal to the sum over one window of 256 driven samples, clip level and window taken by the lock's commit | `make test` (`tb_rx_top:meters`) |
| Saturation status | only the saturating symbol's antenna is marked, in one symbol of one stream, in four symbols of aligned carriers with neighbours of both carriers back to back in the FFT, before PRACH jobs, and from the first FFT stages on | `make test` (`tb_rx_top:sat_one`, `sat_neighbours`, `sat_prach`, `sat_early`) |
| Register map against the register tables | every word of the map read after reset and after writes, VERSION 0x00010001, SLVERR and no change on unmapped and read-only words, strobes, clamps, write-one-to-clear, a second reset, and the commit served on either side of the 16 cycles before a frame start; no fault found | `make test` (`tb_rx_top:regmap`, `regmap_commit`) |
| Write errors and ring rules | DECERR and SLVERR on data and headers of symbol and PRACH rings, the ring in ERROR with PROD and the sequence number held, CLEAR and a new base there, no interrupt for a slot whose header failed, placement written with bits outside its fields, CONS written as SLOTS, the slot-size check at an exact fit; no fault found | `make test` (`tb_rx_top:bus_err_*`, `ring_place`, `ring_cons`, `ring_size_*`) |
| Compression at the edges of the input range | zero input, one tone per stream in one RB at every exponent, a level ramp through exponents 0 to 7 and the packer's saturation, one antenna clipped at the ADC inside and outside the carriers; every RB within its bound except in `comp_tone`, where a low-level tone exceeds the per-bin bound by up to 1.61 times (a known failure, see `doc/known_issues.rst`) | `make test` (`tb_rx_top:comp_*`) |
| PRACH settings at their edges | enable bit clear, empty mask, PRACH on a disabled carrier, formats 5 to 7, format 4 in FDD, with one UpPTS symbol and with extended CP, PRACH_SHIFT 0, NCO word 0xFFFFFFFF, even frames only across both frame orders; every job where the occasion rule puts it, worst repetition 61.1 dB | `make test` (`tb_rx_top:prach_cfg_*`), `make regress` (`prach_cfg_even`, `prach_cfg_even_odd`) |
| Windows in special subframes and at the FFT_ADV limits | UPPTS 0 to 3 under both CP types, FFT_ADV 0 and 127 on every symbol of both CP types, the last window of a frame; worst bin 0.90 of its bound | `make test` (`tb_rx_top:tdd_win_*`, `win_sf1`, `win_adv_*`), `make regress` (`win_frame_end`) |
| Frame structure changed at a commit | TDD pattern, UPPTS (1 to 2 and 2 to 0) and the CP type of every subframe of both carriers changed at one commit; every symbol of both frames against the model, worst bin 0.90 of its bound | `make regress` (`tb_rx_top:commit_u12`, `commit_u20`) |
| Storage | 1,097,166 bits (budget 1.1 Mbit), of which the pool's 113 pages hold 925,696; the report lists every unit | `make synth` |
| Synthesis at the slow corner | 324,271 cells, 102,926 flip-flops, +5 ps estimated setup slack at 491.52 MHz | `make synth` |
| Synthesized block against RTL | proved equal (125 macros compared at their pins) | `make equiv-synth-tba_rx_top` |
| Unit layouts at both corners, 50 ps hold uncertainty (5bab6d2, the receive RTL unchanged since the release) | all 12 units (the eleven units and the 113-page pool) routed with no router violation, both delays on every port, and no negative setup or hold slack at WC and BC; least margins +91.43 ps WC setup (`tba_prach`) and +1.79 ps BC hold (`tba_rxfft`); no fixed die and no RTL change for timing | `make pnr-rx` |
| Routed netlists against RTL (as the layouts) | all 12 units proved equal | `make equiv-rx` |
| Synthesized block at gate level | leaves reset from unknown state with all 10 control outputs known; passes `tb_rx_top:smoke` with its model check (122,321 cycles, 4 slots, 68.88 to 73.03 dB) | `make gatesim-rx`, `make gatesim-rx-top` |

Both blocks:

| Target | Figure | Make target |
|---|---|---|
| Line and branch coverage of the RTL (unit and top-level runs of the landing list, each block or build from its own testbenches), on this landing's RTL | DMA build 95.2 % of lines (2,836 of 2,979) and 96.2 % of branches (3,508 of 3,648); fronthaul build 94.3 % of lines (1,832 of 1,942) and 94.3 % of branches (2,181 of 2,312); receive block 94.6 % of lines (3,484 of 3,681) and 95.3 % of branches (3,259 of 3,420); all merged 94.8 % of lines (8,152 of 8,602) and 95.4 % of branches (8,948 of 9,380); at least 90 % each. The known failure `tb_rx_top:comp_tone` adds no data | `make coverage` |
| Cover bins of the test plan | 167 of 170 hit in CI, all 56 of the receive block and all 39 of the fronthaul build among them; the other 3 listed with their reasons (a late symbol, which the specification rules out at the top level, and two relock bins reached by the release list) | `make coverage` |
| Proofs | page allocator, downlink scheduler progress and hand-off (order per stream, one grid per stream, nothing lost or handed twice, no symbol request, start or play from a relock flush to the end of its drain) proved by k-induction; the receive write master's AXI write rules, header order, producer index steps and header error stop proved by induction, its flush drain checked to depth 24; the receive scheduler's queue bounds, one hand-off per job in push order, PRACH order and flush drops proved by k-induction with the window and PRACH units' admission rule assumed and checked in simulation, and its drain ends within 237 cycles that other page returns do not hold off. The write master's proof found a restart from ERROR on a run rise just before a header error and a slot-size check that passed a negative limit, both fixed | `make formal` |
| Mutants | of 58 deliberate faults (30 of the downlink, 16 of the receive block, 12 of the fronthaul ingress), 51 caught by their tests, 5 proved equivalent, 2 waived with their reasons (M18 left with its line when the CFR's sums were split, M61 drawn in its place did not build and left too, and M62 took its place); the 4 deliberate test bugs all caught (three by `tb_top:full_load_short`, the receive window a sample late by `tb_rx_top:smoke`) | `make mutants` |
| Release list | every line of both lists passed in both simulators on the release RTL with the testbench of commit 014746d, the one known failure `tb_rx_top:comp_tone` aside: 413 lines (the 334 landing lines, the two testbenches without a list and the 77 release lines), 226 of the downlink and 187 of the receive block, 412 passing runs in each simulator, with the two simulators side by side on four jobs each, beside a CI run. The later testbench commits (one sample helper for the meter checks, one run-line setting check, one helper of the model self-tests) ran in CI's landing lists only | `make regress` |
| Release list of the fronthaul build | not run in full; its frame-long runs `full_load20`, `rb_change_wrap`, `tdd_dwpts4` and `slow_bfp4` passed in the team's simulator on the landing's RTL (figures in the fronthaul build's table) | `make regress` |
| CI run time (`.ci/run` on a clean clone with an empty HOME, 8 cores), landing list of 334 lines for both blocks, 4 of them run in Verilator alone and 2 in the team's simulator alone, and two testbenches that run once without a list, so 332 runs in the team's simulator and 334 in Verilator (one of them the known failure `tb_rx_top:comp_tone`); the release list adds 77 lines | 12.9 minutes of wall time and 85.7 core-minutes of user and system time (5,013 s user, 129 s system) on the last commit that changes a test, with the machine otherwise nearly idle; the build folder peaked at 977 MB (sampled every 10 s) and held 215 MB at the end. An earlier run with the release list beside it took 33.6 minutes and 98.2 core-minutes (at most 30 minutes and 120 core-minutes) | `make ci` |
| CI run time on this landing (`.ci/run` on a clean clone with an empty HOME, 8 cores, nothing else running; the landing lists give 435 passing runs in the team's simulator and 437 in Verilator, with the known failure `tb_rx_top:comp_tone` beside them, 58 mutants and 4 test bugs) | passed in 24.3 minutes of wall time and 166 core-minutes (9,573 s user, 385 s system), above the 120 core-minutes allowed and the 90 aimed at (see the known issues); the build folder peaked at about 1.1 GB (sampled every 10 s) | `make ci` |

Open items are listed in `doc/known_issues.rst`.
