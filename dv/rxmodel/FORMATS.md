# Receive block test files

A receive test runs in three steps. `rx_stim.py` writes the stimulus and the
settings into the run folder before the simulation, the testbench drives them
and dumps every published slot into `slots.txt`, and `check_rx.py` compares
the dump with the double-precision model after the run.

```
python3 dv/rxmodel/rx_stim.py RUNDIR SEED TESTNAME [key=value ...]
python3 dv/rxmodel/check_rx.py RUNDIR
```

Every cycle number in these files counts clock edges from the end of the
first reset: cycle 0 is the first rising edge at which `i_rst_n` is sampled
high. An input "in cycle t" is the value sampled at edge t. Lines starting
with `#` are comments in every text file, and blank lines are skipped.

## Files written before the run

| File | Reader | Contents |
|------|--------|----------|
| `case.json` | model, checker | settings, timing facts, expected symbols |
| `tb.txt` | testbench | the facts of case.json the testbench needs, one per line |
| `regs.txt` | testbench | AXI4-Lite register writes |
| `adc.hex` | testbench, model | one line per ADC sample slot |
| `cadence.txt` | testbench, model | slots with the valid withheld, extra valids (may be empty) |

### Test names and keys

The test name selects a kind by the words it contains: `full` (both carriers
at 100 RBs, uncompressed), `comp` (both compressed), `ext` (extended CP in
every subframe), `tdd` (subframe 0 special, subframe 1 uplink or downlink),
`cadence` (withheld and extra valids), `relock` (a second lock with new
settings after a relock). Anything else draws every setting at random.

A name containing `prach` adds PRACH on both carriers: `prach` draws each
carrier's format, `prach0` to `prach4` fix it, `prach_x2` runs a format 1 or
3 occasion in subframe 9 of frame 0 with a commit at the start of frame 1
that changes the PRACH frequency, format and shift (the new bank has
occasions in subframes 0, which the running occasion makes skip, and 2), and
`prach_load` is FDD with format 0 in every subframe of both carriers at
100 RBs uncompressed. A format 4 carrier sets TDD configuration 0
(`DSUUUDSUUU`) with UPPTS = 2 unless `tdd_pattern` is given. Each occasion
that may be taken carries its own preamble (see `prach` below), and the run
covers the first `prach_occasions` taken occasions of each carrier. PRACH
draws use a generator of their own, so names without `prach` keep their
cases, and the stream gains of a PRACH test sit at the top of their range.

`key=value` words fix single settings. A leading `+` is dropped, `test=` is
ignored, and keys that the generator does not know, and words without a
value, are left to the testbench and listed in its output.

| Key | Meaning |
|-----|---------|
| `n_rb0`, `n_rb1`, `en0`, `en1`, `comp0`, `comp1`, `cp_mask0`, `cp_mask1`, `fft_adv0`, `fft_adv1`, `fft_shift0`, `fft_shift1` | carrier settings of the first lock |
| the same names with `_2` (`n_rb0_2`, ...) except the shifts, and `tdd_pattern_2`, `uppts_2` | settings of the second lock or of the frame 1 bank, the rest drawn |
| `commit` | 1: the `_2` settings form a second bank of the same lock from frame 1 on, with a commit in service; TDD pattern, UPPTS and the ADC level stay unless given |
| `freq0`, `freq1` | NCO_FREQ words |
| `gain` | u1.15 gain of every stream |
| `tdd_pattern`, `uppts`, `advance`, `sfn_init`, `adc_phase`, `pulse` | as named, first lock |
| `symbols` | symbol windows per lock that the run must cover (default 4 to 8, `full` 6), with `commit` also windows of frame 1 |
| `margin` | latency margin in cycles (default 60,000) |
| `skips`, `extras` | number of withheld and extra valids |
| `relock`, `reset` | 1: a second lock after a relock, or after a reset of `reset_len` cycles (default 20) |
| `relock_gap` | cycles from the relock or reset to the second pulse (default 40,000) |
| `slots0`, `slots1`, `slot_stride0`, `slot_stride1`, `block_stride0`, `block_stride1` | ring geometry, also too small for a bank (default 64 slots and strides that fit) |
| `level` | ADC level, dB of complex rms below 32,768 (default -10) |
| `modulation` | `qpsk`, `16qam`, `64qam` or `mixed` (default) |
| `prach_en0`, `prach_en1` | PRACH enable (default 1 in a PRACH test) |
| `prach_format0`, `prach_format1` | format 0 to 4 (5 to 7 enter the frame bank disabled) |
| `prach_mask0`, `prach_mask1` | subframe mask (default: one of the first allowed subframes, the others at random) |
| `prach_even0`, `prach_even1` | even frames only |
| `prach_prb0`, `prach_prb1` | first of the preamble's six RBs, 0 to N - 6 |
| `prach_nco0`, `prach_nco1` | PRACH_NCO word (default: the preamble's centre, so that subcarrier 0 lands at bin -419 or -69) |
| `prach_shift0`, `prach_shift1` | PRACH FFT shifts (default: 0x6C8 for five, stages 10, 9, 7, 6, 3, 8, 5, 4, 2, 1, 0 in that order) |
| `prach_level` | preamble power in dB against the data power of six RBs (default -4 to -1) |
| `prach_occasions` | taken occasions per carrier that the run covers (default 1, `prach_x2` 2, `prach_load` 3) |
| `prach_margin` | latency margin of a PRACH repetition in cycles (default 120,000), as `margin` for symbols |
| `slots2`, `slots3`, `slot_stride2`, `slot_stride3`, `block_stride2`, `block_stride3` | PRACH ring geometry |
| `prach_format0_2`, `prach_mask0_2` and the other PRACH keys with `_2` | PRACH settings of the second lock |
| `relock_after_prach` | with `relock`: the relock comes this many cycles after the last sequence sample of the first repetition of the first lock's first taken occasion |
| `frames` | a frame-periodic case of this many frames from S0 (see below); it takes no relock, reset, commit, cadence errors or `prach_even` |

The PRACH keys set the first lock. A second lock draws its own PRACH
settings with the same formats, except those that the keys ending in `_2` fix.

With `frames=F` the case sends the same frame of samples F times and ends
`max(margin, prach_margin)` cycles after the end of frame F - 1. The
baseband of one frame (QAM points and the preambles of frame 0's occasions)
is interpolated as a circle, the carrier NCO words are rounded to multiples
of 2^18 so that their phase returns after a frame, and every later
occasion carries frame 0's preamble of its subframe. Every whole frame must
hold the same occasions in the same states, none running into the next
frame.

### regs.txt

One write per line, `ADDR DATA` in hexadecimal without a prefix (`08C 0000004A`),
with the byte addresses of `rtl/tba_rx_pkg.sv`. The lines before the first
`@cycle` line are written in order after reset and before the first pulse.
A line `@cycle N` (decimal) starts a section whose writes begin in cycle N, in
order, one after the other. Sections ascend in N. Every section ends with
CTRL = 1 (commit request). The relock section starts with CTRL = 2, and the
section after a reset repeats every setting, the rings included. The
sections of `commit` and `prach_x2` write every shadowed setting of the
frame 1 bank, from the start of subframe 9 of frame 0 (`commit`) or half a
frame after S0 (`prach_x2`). Rings 2 and 3 are set up and started when their
carrier has PRACH in any bank.

### adc.hex

Line k is driven in cycle `adc_first_cycle + 4 k` with `i_adc_valid` high.
It holds 32 hex digits, the 128-bit value `{iq[3], iq[2], iq[1], iq[0]}`:
antenna 3's word first and antenna 0's last, each word Q in [31:16] and I in
[15:0], two's complement. After the last line the testbench keeps the cadence
with zero data until `run_cycles`, or, when `adc_period` P is set, drives
line `N - P + (k - N) mod P` in slot k of a file of N lines. `i_adc_valid` is low in every cycle
that is not a slot (except extras below). During a reset the lines go on
being counted.

### cadence.txt

- `skip K`: in the slot of line K the valid is held low. The line's data is
  still driven (it is deliberately not zero), and the model takes zero.
- `extra K D`: an extra valid in cycle `adc_first_cycle + 4 K + D`, D from 1
  to 3, with the data of line K inverted. The block must ignore it.

Both appear only in a locked stretch, from 64 cycles after a locking pulse
to 64 cycles before the relock or reset that ends the lock, so each one
counts one cadence error. `expect_counters.cadence` holds those after the
last reset.

### case.json

| Key | Meaning |
|-----|---------|
| `test`, `seed` | test name and seed the generator was called with |
| `run_cycles` | cycle in which the testbench stops, dumps and ends |
| `adc_first_cycle`, `adc_phase`, `adc_lines` | first slot driven, its phase mod 4, line count of adc.hex |
| `pulse_cycles` | every cycle with `i_frame_pulse` high |
| `resets` | `{"cycle": C, "length": L}`: `i_rst_n` low in cycles C to C + L - 1 |
| `locks` | one entry per lock, see below |
| `rings` | per ring r: `base`, `slots`, `slot_stride`, `block_stride`, `run` |
| `symbols` | expected received symbols in time order, see below |
| `expect_counters` | counter name to value at the end: `pulse_err`, `cadence`, the four saturation counters, `prach_skip` |
| `latency_margin` | cycles from a window's last sample by which its slot must be published |
| `adc_period` | frame-periodic cases only: the file's last `adc_period` lines repeat to the run end (one frame, 1,228,800 lines) |
| `level_dbfs`, `modulation` | signal level and modulation |
| `prach_occasions`, `prach`, `prach_margin` | PRACH tests only: the occasions, the expected PRACH slots (see below) and their latency margin |
| `sat` | `sat_` tests only: `jobs`, the `[lock, car, frame, subframe, symbol, ant]` of every job planned to saturate the FFT, and `over`, the tone's bin over full scale |

A lock entry holds `pulse` (cycle), `advance` (RX_ADVANCE), `sfn_init`,
`s0` (cycle of the first frame start), `relock_cycle` and `reset_cycle`
(cycle of the CTRL[1] write or of the reset that ends this lock, or null)
and `banks`, a list of `{"frame": F, ...settings}` where the entry with the
largest F not above a frame applies to it. Settings: `tdd_pattern`, `uppts`,
`car_en[c]`, `n_rb[c]`, `comp[c]`, `cp_mask[c]`, `fft_shift[c]`,
`fft_adv[c]`, `nco_freq[c]`, `gain[c][a]` (u1.15), and in a PRACH test
`prach_en[c]`, `prach_format[c]`, `prach_even[c]`, `prach_mask[c]`,
`prach_nco[c]`, `prach_shift[c]` (the register fields) and `prach_prb[c]`
(the first RB of the sent preamble). A bank without `prach_en` has no PRACH.

A symbol entry holds `lock`, `car`, `frame`, `sfn`, `subframe`, `symbol`,
`cp_ext`, `n_rb`, `comp`, `fft_shift`, `win_start` (Ts index in the frame of
the first window sample), `first_cycle` and `last_cycle` (cycles of the ADC
slots of the window's first and last stream samples) and `required`. A
required symbol must be published by the end of its lock. An optional one
(its window ends within `latency_margin` of the run end, the relock or the
reset) may be missing, but if it is published it is checked like the others.
A window that ends at or after the end of its lock is not listed, and a slot
for it fails the check.

`prach_occasions` lists every occasion whose record comes before its lock
ends, in time order: `lock`, `car`, `frame`, `sfn`, `subframe`, `format`,
`start` (Ts in the frame of the first CP sample), `seq_start` (of
repetition 0), `nco_freq` and `fft_shift` (from the occasion's own bank),
`first_cycle` (cycle of the first CP sample), `end_cycle` (cycle of the last
sequence sample), `state` and, unless skipped, the sent preamble: `root`
(u), `n_cs` (N_CS of TS 36.211 tables 5.7.2-2 and 5.7.2-3), `cyclic_shift`
(C_v, a multiple of N_CS), `delay` (Ts, whole, below N_CS x sequence / N_ZC),
`phases` (radians per antenna), `prb`, `level_db` and `detect` (the NCO word
is the preamble's centre, so the detection check applies). `state` is
`taken`, `skipped` (the first CP sample comes before the end of the carrier's
running occasion) or `undecided` (less than 240 Ts after that end).

`prach` lists the expected PRACH slots, one per repetition of every taken or
undecided occasion whose last sequence sample comes before its lock ends, in
time order: the occasion's fields without `end_cycle`, and `rep`,
`first_cycle` and `last_cycle` (cycles of the repetition's first and last
sequence samples) and `required` (taken, and its last sequence sample
`prach_margin` cycles or more before the end of its lock). PRACH jobs wait
behind every symbol job, so their slots come later than symbol slots: in a
first run of the block the slots of a format 0 occasion on both carriers
came 37,000 to 40,000 cycles after the last sequence sample.

### tb.txt

One fact per line, words separated by spaces, every number decimal.
Repeated kinds keep their order.

```
run_cycles N
adc_first_cycle N
adc_phase N
adc_lines N
latency_margin N
prach_margin N                                PRACH tests only
pulse CYCLE                                   one line per pulse, ascending
reset CYCLE LENGTH                            i_rst_n low in cycles CYCLE to CYCLE + LENGTH - 1
lock L PULSE ADVANCE SFN_INIT S0 RELOCK       RELOCK -1 for none
bank L FRAME TDD UPPTS CAR_EN N0 N1 COMP0 COMP1 CPMASK0 CPMASK1 ADV0 ADV1
ring R BASE SLOTS SLOT_STRIDE BLOCK_STRIDE RUN
sym L CAR FRAME SFN SF SYM CP_EXT N_RB COMP FIRST_CYCLE LAST_CYCLE REQUIRED
prach L CAR FRAME SFN SF REP FORMAT FIRST_CYCLE LAST_CYCLE REQUIRED
prach_skip L CAR FRAME SFN SF CYCLE           an occasion skipped, CYCLE its first CP sample
expect NAME VALUE                             one line per counter of expect_counters
adc_period N                                  frame-periodic cases only
```

TDD is the TDD_PATTERN register value, CAR_EN has bit c for carrier c, and
the other bank words are the per-carrier settings of case.json.

## File written by the testbench

### slots.txt

One line per published slot, in the order in which the rings' PROD advanced:

```
RING INDEX CYCLE H0 H1 ... H15 B0 B1 B2 B3
```

- RING, INDEX, CYCLE: decimal ring number, slot index (PROD before it
  advanced) and the cycle in which PROD advanced.
- H0 to H15: the sixteen header words as 8 hex digits each (the value of the
  little-endian 32-bit word, so SFN is in the last three digits of H0).
- B0 to B3: antenna a's block as hex bytes in address order, two digits per
  byte, no spaces, from `BASE + INDEX x SLOT_STRIDE + 64 + a x BLOCK_STRIDE`
  for the padded block length, D (H4 [15:0]) rounded up to 16 bytes. The
  block of an antenna with the lost or the bus-error status is dumped all
  the same and not compared.

A PRACH slot (rings 2 and 3) has the same layout. Its block holds one
32-bit word per bin, bins -419 to 419 (format 4: -69 to 69) in that order,
I in [15:0] and Q in [31:16], so D is 3,356 (556) bytes and the dump has
3,360 (560).

We suggest the DDR model starts filled with a nonzero byte (for example
`CD`), so unwritten data and nonzero padding are seen.

After the slots, in this order:

- `DROP LOCK CAR FRAME SUBFRAME SYMBOL REASON`: a symbol that the testbench's
  own model lets go missing, REASON one of `ring_full`, `slot_size`,
  `stopped`, `flush`, `reset`, `header_err` (a header write answered with an
  error, so the slot is never published) or `refused` (the record found no
  room in the job queue, so no antenna was received and four overruns were
  counted). The checker accepts a required symbol as missing only with its
  DROP line. At most one DROP line names a symbol, and never one with a
  published slot.
- `PDROP LOCK CAR FRAME SUBFRAME REP REASON`: the same for a PRACH repetition.
- `EXPECT I VALUE` or `EXPECT I LOW HIGH`: the testbench's expected value of
  counter I, or the range it allows (decimal, both ends included). A range
  is given where a drop hides what the counter saw, for example the lost
  antennas of a slot that was never written.
- `CNT I VALUE`: counter I (the rx_evt_t bit, the register at `0x200 + 4 I`)
  read at the end, VALUE in hex. Optional, but when present every counter 0
  to 10 must be listed. Each is compared with the `EXPECT` line of I if there
  is one, else with `expect_counters`, else not at all (ring full, slot size,
  overrun and bus error are the testbench's).
- `END CYCLE`: the last line, written after the final dump. A file without
  it counts as truncated, and the check fails.

## What the checker decides

- Each ring's slots are matched in order to the expected symbols of its
  carrier by SFN, subframe and symbol. A slot that matches no expected
  symbol, or a required symbol with neither a slot nor a DROP line, fails.
- Header: the tags, extended CP, carrier, kind 0, RB count, compressed flag,
  data size, words 5 to 15 zero. The sequence number counts 0, 1, 2, ... per
  ring from the start and again from 0 after each reset. INDEX must be below
  SLOTS; the order of indices is the testbench's to check.
- Status: the saturated bit must be set where the model's bins exceed
  16 bits by more than the bound, and clear where they stay inside by more
  than the bound. It must also be set where an FFT stage of the model
  exceeds the unit's range (see FFT saturation below), and then the bins
  of that antenna are not checked for accuracy. A lost or bus-error bit is accepted only when the
  testbench allows a nonzero overrun or bus error count (`EXPECT 6` or
  `EXPECT 9`), and that antenna's bins are then skipped.
- Overruns: the overrun counter must hold at least the lost antennas of the
  slots published since the last reset plus four for each `refused` DROP or
  PDROP line since, whatever the EXPECT line says.
- Bins and padding, by the bounds of doc/rx_interface/accuracy.rst.
- PRACH rings in the same way against `prach` by SFN, subframe and
  repetition, with PDROP lines for the drops: header kind 1, carrier,
  extended CP 0, format in word 1 [6:0], compressed 0, data size, sequence
  numbers per ring. Every bin within its PRACH bound, 60 dB of model energy
  over error energy per antenna and repetition, the saturated bit as for
  symbols, and the preamble found at the sent delay on every antenna where
  `detect` is set (the detection of the accuracy notes). A case with a
  required repetition fails when no PRACH block was checked.

### A frame-periodic case

The model takes the samples as the testbench drives them, up to half a
frame past frame 1. A symbol or repetition of frame 2 or later is checked
against the model's output for its twin in frame 1 (the same subframe,
symbol and repetition), which sees the same samples. The checker refuses
such a case unless it has one lock with one bank, no reset or withheld
valid, NCO words whose phase returns after a frame and a file whose
repeated part starts before frame 1. Headers and sequence numbers are
checked for every slot as in any other case. Such a case allows no drop:
every DROP or PDROP line fails it, a lost or bus-error status fails its
antenna, and the overrun, ring full, slot size and bus error counters must
be 0 whatever the EXPECT lines say.

### A commit in service

With `commit=1` the settings change in service: one carrier can move from
6 to 100 RBs or from compressed to uncompressed while the other runs. A
pattern with few uplink subframes, such as `tdd_pattern=0x80002`
(subframes 0 and 9 uplink), keeps frame 0 short.

## Requests to the testbench

PRACH needed these changes in dv/rxtop, and the testbench has them now:

- the `prach` lines of tb.txt read and the PRACH slots of rings 2 and 3
  predicted and resolved like the symbol slots, with PDROP lines for the
  repetitions that its own model lets go missing,
- the PRACH interrupt bit expected when a PRACH slot is published,
- RXR_SEQ and RXR_PROD compared for all four rings at the end,
- `EXPECT 10` (PRACH skip) from its own count of skipped occasions,
- PRACH tests in tb_rx_top.tests. The runner hands the test's own name to
  rx_stim.py, so the name carries the word (`prach0` to `prach4`, `prach`,
  `prach_x2`, `prach_load`).

## FFT saturation

The FFT unit's input, its eleven stages (18 bits, s2.15) and its bins
(s2.13) share one range, 32,768 s2.13 LSB. For each job the model takes the
magnitude of the rotated input and of every stage output, stage s being the
2^(s+1)-point DFT over samples 2^(10-s) apart, scaled by the shifts of stage
s and the ones before. No twiddle changes a magnitude. Below 0.95 of the
range neither part can saturate, and above 1.05 sqrt(2) of it one must.
Between the two the checker makes no prediction.

Test names starting with `sat_` add a tone on bin 6N + 5 of the chosen
windows, exactly 2048 stream samples long, so that the tone's bin is
`sat_over` (default 4) times full scale. `sat_one` chooses symbol
`sat_index` (default 2) of carrier `sat_car` (0) on antenna `sat_ant` (1),
`sat_neighbours` four jobs of both carriers, and `sat_prach` two jobs that
end their symbol times while a format 2 occasion of subframe 0 finishes its
repetitions. Any other `sat_` name (`sat_early`) chooses as `sat_one` does. The generator refuses a case in which a chosen job peaks below
twice the saturation threshold, another job or a PRACH job above 0.75 of the
range, a stream sample near the DDC's limit, or a chosen carrier that is
compressed. The checker then requires that the model predicts exactly the
planned jobs, that every planned job was checked, that no job lies in the
band, and that the FFT counter lies between the number of planned jobs and
4,152 cycles for each (a cycle after a job's first read to a cycle after
its last write).


## Compression edge runs

Test names starting with `comp_zero`, `comp_tone`, `comp_ramp` and
`comp_clip` keep the drawn settings and replace the ADC samples
(`rx_edges.py`). Both carriers must be enabled and compressed for
`comp_tone` and `comp_ramp`. `comp_zero` drives zeros. `comp_tone` puts one
tone per stream on the subcarrier of its plan, `comp_ramp` two tones per
stream whose level and phase step in the CP gap before each window through
ten levels, and `comp_clip` adds to the drawn signal a tone of `hot_over`
(default 1.5) times full scale on antenna `hot_ant` (2), on bin 3 of
carrier 0, for `hot_count` (3) symbols from symbol `hot_first` (2) of
carrier 0, clipped at the ADC. With `hot_mhz` the tone sits that far from
the centre of the ADC band instead, and the case must then show no
saturation after the ADC.

The generator refuses a case whose model misses the plan: a planned RB
without its exponent, an empty RB above e = 0, a stage of the FFT near its
range (`comp_tone`, `comp_ramp`), or a job whose FFT saturation is not the
planned one or lies in the band without prediction (`comp_clip`).

case.json then holds `edges`: `kind`, and for `comp_clip` the `hot_` keys,
`hot_lines` (first and last adc.hex line of the tone), `hot_jobs` (job keys
as in `sat`) and `ddc_saturations`, the fewest and most stream samples of
all eight streams whose I or Q saturates. The checker takes the counters
that these runs decide from there, not from `expect_counters`.
