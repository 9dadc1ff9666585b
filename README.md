# Touba-LPHY

Touba-LPHY is an LTE downlink low-PHY and digital front end for a
four-antenna, two-carrier small-cell SoC. It fetches each OFDM symbol's
frequency-domain grid from DDR, runs all eight carrier-antenna streams through
one shared 2048-point IFFT, adds the cyclic prefix with windowing, interpolates
to 122.88 Msps, mixes each carrier to its offset, cancels peaks and drives four
DAC sample ports. Everything runs on one 491.52 MHz clock.

```
  AXI4-Lite --> tba_regs ---- frame bank, commands, counters ---- tba_timer <-- i_frame_pulse
                                                                     | symbol records
  AXI4 <==> tba_dma ==> tba_grid ==> tba_fft ==> page pool ==> tba_cpw --> tba_duc --> tba_mix --> tba_cfr --> tba_dac --> 4 DAC ports
               ^           ^            ^           ^             ^
               +-----------+----------- tba_sched --+-------------+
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
- Raised-cosine windowing with overlap-add of 0 to 64 samples, ramps at gaps
  and at the end of DwPTS.
- Two time-shared half-band interpolators, one 32-bit NCO per carrier, gains,
  carrier sum and per-antenna delay.
- Two-stage peak cancellation with four pulse generators per stage and
  antenna.
- Four 32-bit IQ DAC ports with power, peak and clip meters.
- AXI4-Lite registers with shadow banks that commit at a frame boundary, an
  interrupt and saturating event counters. The C header is
  `include/tba_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `tba.f` (synthesis) and `tba_models.f` (macro simulation models) |
| `include/` | C register header |
| `dv/` | unit and top-level testbenches, the double-precision model, test runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | constraints and layout settings |
| `doc/` | specification (`interface.rst`), architecture, verification plan, design review, known issues |
| `tools/` | everything that names the simulator, synthesis, layout and equivalence tools; see `tools/README.rst` |
| `scripts/` | storage report, mutant draw and run, constant-table generators |

## Building and testing

The test command is

```
make lint elab test
```

`make lint` runs Verilator and slang on the design, `make elab` runs the
synthesis tool's design lint, and `make test` runs the model self-tests and
every testbench in the team's simulator and in Verilator. The machine needs the
tools listed in `tools/README.rst`, Python 3 with the packages of
`requirements-dev.txt`, and `FLOW_HOME` pointing at the OpenROAD flow scripts
for `make synth`.

## Measured results

Results are filled in from the make targets that measured them.
