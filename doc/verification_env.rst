Top-level testbench
-------------------

The top-level testbench (``dv/top/tb_top.sv``) drives the whole block through
its ports with plain SystemVerilog classes in ``tba_env_pkg``. Every
component runs its own task and meets the others through the cycle counter of
the control interface, which counts clock periods. Inputs are driven on the
falling edge and outputs are sampled on the rising edge, so a value driven
while the counter reads n is seen by the design in cycle n, and a value sampled
at the edge that ends cycle n is the design's output in cycle n. Every cycle
below is counted this way, and the capture files count from the cycle of the
locking pulse.

The same testbench compiles in the simulator and in Verilator 5.052. Bulk data
comes from ``$urandom`` and no class relies on ``randomize()``.

Components
~~~~~~~~~~

===================  ===========================================================
Class                Role
===================  ===========================================================
``tba_ddr_model``    AXI4 slave on a sparse memory of 128-bit words
``tba_axil_driver``  AXI4-Lite master, one access at a time
``tba_pulse_model``  frame pulse every 4,915,200 cycles, with shift, drop and
                     extra pulses
``tba_sw_model``     register programming, descriptor rings, grids and doorbells
``tba_dac_monitor``  every cycle with ``o_dac_valid`` high, with its four samples
``tba_ref_model``    frame structure, deadlines, descriptor matching, expected
                     counters and status words, decoded grids
``tba_scoreboard``   DAC samples against the reference model
``tba_capture``      capture files for the Python model
``tba_tests``        the test programs selected by ``+test=NAME``
===================  ===========================================================

DDR model
~~~~~~~~~

Each read burst gets a latency drawn uniformly from 20 to 983 cycles (2 us)
from its AR handshake. Bursts of one ID return in order, so a burst never
starts before the one ahead of it on its ID, and bursts of different IDs
interleave only between bursts. ARREADY, AWREADY and WREADY are each high in
70 % of the cycles, and RVALID and BVALID drop in 15 % and 30 % of the cycles
they could be high. A word address can be marked to answer SLVERR on reads or
writes. A reset drops every queued transaction.

The model flags these as errors:

- a burst that is not INCR of 16-byte beats, is longer than 64 beats or
  crosses a 4 KiB boundary,
- more than eight reads, seven grid reads or two writes in flight,
- ARCACHE or AWCACHE other than 0011, or a non-zero ARPROT or AWPROT,
- a descriptor read (ID 1) other than four beats at a 64-byte boundary,
- a write other than one beat with ID 2 to byte 48 of a descriptor with
  WSTRB ``0x000F``,
- AR or AW that changes or drops before its handshake,
- a read of an address software never wrote,
- a valid or ready of the master high in reset after its first cycle.

Software model
~~~~~~~~~~~~~~

The software model writes the whole frame bank, requests a commit and enables
the rings before the lock. It then posts a descriptor for every transmitted
symbol of the run in time order. Each ring entry owns four grid buffers of
16 KiB, and a grid starts at a random 16-byte offset inside its buffer so that
bursts meet 4 KiB boundaries. Grid values are QPSK, 16QAM or 64QAM points
with an RMS of 4,096 (0.5 in s2.13). Software keeps one entry free, polls
``RING_HEAD`` while the ring is full, and reuses an entry and its grid buffers
only after the head has passed it. The cycle in which each doorbell write took
effect is the cycle its BVALID rose, and that cycle is the descriptor's
visibility time for the model.

Reference model
~~~~~~~~~~~~~~~

The model lists every symbol of both carriers from the frame bank: its tag,
CP length, start ``p + 4,915,200 (f + 1) - ADVANCE + 16 t`` at the DAC port
with antenna delay 0, gate length and last-transmitted flag. The descriptor
deadline of a symbol is its start minus ``L_OUT``, ``GRID_LEAD`` and
``DESC_LEAD``.

Descriptors are matched to symbols in ring order, one carrier at a time,
with the consumption rules of the DMA section. The captured tail of a symbol
holds every descriptor whose doorbell took effect in or before the deadline
cycle, and L is the tag of the last symbol that got a result.

- No descriptor left before the captured tail: the symbol is missing.
- A descriptor read that answered SLVERR: status bus error, antennas 0xF.
- Symbol index or subframe out of range: status invalid.
- A tag not after L: status late.
- A tag before the symbol's: status invalid after the first result, late
  before it.
- The symbol's own tag: it serves the symbol, or gets status invalid (RB count
  0, RB range beyond the carrier, CP type wrong) and the symbol is zero.
- A tag after the symbol's: the symbol is missing.

A missing or invalid symbol is zero on all four antennas. A grid read that
answered SLVERR zeroes its antenna, counts one bus error, and turns the status
into bus error with that antenna's bit set. A status write that answered
SLVERR counts one bus error and leaves the status word unwritten.

The decoded grid of a served symbol follows the compression rule of the
interface specification for each RB, with zeros outside the descriptor's RB
range.

Checks
~~~~~~

The scoreboard works on the samples the monitor captured.

- ``o_dac_valid`` lies on the 4-cycle grid of the first frame start, is never
  high before the lock or in reset after its first cycle, and has no gap.
- Every sample of an antenna where no carrier's gate is open is exactly zero.
  A gate is open from a symbol's start at that antenna for 16 ``gate_len``
  cycles.
- With W = 0, a non-zero symbol that follows a closed gate has a non-zero
  first sample at its start cycle, and one that ends before a closed gate has
  a non-zero last sample.
- Every symbol with a non-zero grid has a non-zero sample inside its gate.
- No sample carries an unknown bit, and ``o_dac_valid`` is never unknown out
  of reset. The DDR model also refuses unknown valids, readies and AR or W
  payloads.
- With CFR bypassed, a zero symbol (or one with an all-zero grid) is exactly
  zero from 32 + W samples (30.72 Msps) after its start to 32 samples before
  its gate end, where the other carrier has no gate open there.

After the run the test reads the event counters and compares missing, late
and invalid descriptor, grid late, bus error, late symbol and pulse error
with the model (the tests that move a pulse add the pulse errors they cause). It compares the status word of every descriptor whose grid
deadline, or for a late descriptor whose visibility, lies at least 4,000 or
20,000 cycles before the end. ``REG_ID`` must read the block identifier when
the read is offered in the first cycle after every reset, and ``REG_STATUS`` must show the block
locked with no commit pending at the end. The AXI4-Lite driver checks that
BVALID rises in the cycle after the later of the AW and W handshakes, and
RVALID three cycles after the AR handshake.

Valids and readies of both buses and ``o_dac_valid`` must be low in every
reset cycle after the first. The top-level reset rule asks for low outputs in
the first reset cycle too, while the DMA section lets its registered outputs
fall at the first reset edge, so ``+strict_reset`` checks the first cycle as
well.

Sample values are left to the double-precision model, which reads the
capture described in the verification notes.

Tests
~~~~~

Runs are listed in ``dv/top/tb_top.tests``. ADVANCE is at ADVANCE_MAX, so the
first frame starts LOOKAHEAD + L_OUT + TIMER_LEAD cycles after the lock, and
the lock comes 400 cycles after programming ends. Unless a test says
otherwise, both carriers have 100 RBs, FDD, normal CP, W = 0, CFR bypassed,
antenna delays 0 and a ring of 64 entries, and the descriptors cover the
whole RB range.

==================  =========================================================
Test                Stimulus
==================  =========================================================
``smoke``           carrier 0 only; antenna 1 shares the grid of antenna 0,
                    antenna 2 has an all-zero grid; a stray frame pulse
``full``            random QPSK, 16QAM and 64QAM grids, an extended-CP
                    subframe on each carrier, W = 0 and 32, accuracy check
``rand``            random RB counts with the specified shift schedule,
                    random RB ranges, NCO offsets, gains, antenna delays and
                    CP mask, subframes 0 and 1 special with a random DwPTS
                    configuration, rings of 8 entries, accuracy check
``odd_rb``          75 and 15 RBs, every RB range ending at RB N / 2, which
                    spans DC, accuracy check
``cfr``             NCO offsets, W = 16, both CFR stages at 8 dB above the
                    expected RMS, PAPR and EVM check
``reset``           block reset with reads in flight, new settings, rings and
                    buffers, lock at a new pulse, accuracy check of the second
                    lock
``late_desc``       one doorbell one cycle after its symbol's deadline and one
                    exactly at its deadline, interrupt status and ``o_irq``
``cp_ext_win``      an extended-CP subframe after a normal-CP one, W = 64 on
                    both carriers, accuracy check
``dwpts``           TDD with special subframe configuration 0, W = 64 on
                    carrier 0, CFR on, exact zeros in the guard period
``reconfig``        carrier 0 from 6 to 100 RBs at the first frame boundary
                    while carrier 1 runs, the next pulse one cycle late
                    (two pulse errors), accuracy check over both frames
``bus_err``         SLVERR on a grid beat, a descriptor read and a status
                    write, accuracy check
``relock``          ``CTRL.RELOCK`` in mid-traffic, rings enabled again once
                    the flush is over, new settings, lock at a new pulse,
                    silence between the locks, accuracy check
==================  =========================================================

``+cycles=N`` changes the length of a run, counted from the locking pulse.
The ``reconfig`` run needs a whole frame, about 5.2 million cycles, and takes
about 50 s in the simulator. The others take 10 to 25 s each.
