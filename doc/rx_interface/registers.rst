Registers
---------

The register file is an AXI4-Lite slave with a 12-bit byte address and 32-bit
data, built on the downlink block's slave. Every register is one 32-bit word.
Address bits [1:0] are ignored, and ``AWPROT`` and ``ARPROT`` are not checked.
The C header ``include/tba_rx_regs.h`` gives every offset, field and limit
below as a macro.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

- AW and W are independent and may come in either order or together. One
  write and one read are served at a time. ``AWREADY`` and ``WREADY`` are low
  from the handshake of their channel through the cycle of the B handshake,
  and ``ARREADY`` from the AR handshake through the cycle of the R handshake.
- A write takes effect in its update cycle u, the cycle after the later of
  its AW and W handshakes. From cycle u the register reads the new value, its
  output to the other units shows it, and ``BVALID`` is high. Command pulses
  are high in cycle u only.
- A read returns ``RVALID`` three cycles after the AR handshake, with the
  value that the register holds in the cycle after the handshake.
- A byte with its strobe low keeps its old value, and a write-one command bit
  acts only if strobe 0 is set. A clamped register compares the whole word
  after the strobes are applied.
- A write to an unmapped address or to a read-only register returns SLVERR
  and changes nothing. A read of an unmapped address returns SLVERR with data
  0. Every other access returns OKAY, including a placement write that a ring
  ignores. Bits outside a register's fields read 0 and ignore writes.
- B and R wait for ``BREADY`` and ``RREADY`` as long as needed, with the
  response held stable.
- While ``i_rst_n`` is low every ready and valid output is low. In the first
  cycle after reset the readies are still low, and a transfer offered in that
  cycle is accepted in the second. After reset every register holds the reset
  value of the map.

Register map
~~~~~~~~~~~~

Access: RW read-write, RO read-only, W1C write one to clear, WC write bit 0 to
clear, S shadowed, P ring placement (see Ring registers). Carrier registers
sit at ``0x080 + 0x40 c``, ring registers at ``0x100 + 0x40 r``, counters at
``0x200 + 4 e`` and meters at ``0x280 + 0x10 a``.

====================  ==================  ======  ============  ==================================================
Offset                Name                Access  Reset         Fields
====================  ==================  ======  ============  ==================================================
0x000                 ID                  RO      0x54425258    block identifier
0x004                 VERSION             RO      0x00010001    [31:16] major, [15:0] minor (release 1.1)
0x008                 CTRL                RW      0             [0] COMMIT_REQ, [1] RELOCK (reads 0)
0x00C                 STATUS              RO      0             [0] locked, [1] commit pending, [2] flush busy
0x010                 IRQ_STATUS          W1C     0             [10:0] events, [11] SF_DONE0, [12] SF_DONE1,
                                                                [13] PRACH, [14] COMMIT, [15] LOCKED
0x014                 IRQ_ENABLE          RW      0             [15:0] one enable per IRQ_STATUS bit
0x018                 ADVANCE             RW      0             [22:0] RX_ADVANCE in cycles, values above
                                                                RX_ADVANCE_MAX = 4,907,008 are stored as
                                                                4,907,008
0x01C                 SFN_INIT            RW      0             [9:0] SFN of the first frame after a lock
0x020                 FRAME_STATUS        RO      0             [9:0] SFN, [13:10] subframe, from the timer
0x024                 POOL_STATUS         RO      \-            [7:0] free pages, [23:16] fewest free pages,
                                                                from the scheduler
0x040                 TDD_PATTERN         RW S    0x000AAAAA    [2s+1:2s] type of subframe s: 0 D, 1 S, 2 U,
                                                                3 treated as U (reset: FDD)
0x044                 UPPTS               RW S    0             [1:0] uplink symbols at the end of an S
                                                                subframe, values above 2 are stored as 2
0x048                 METER_CTRL          RW S    10            [4:0] log2 of the power window
0x04C                 CLIP_LEVEL          RW S    0x7FFF        [15:0] clip level
0x080 + 0x40c         CAR_CTRL            RW S    0x00006400    [0] enable, [14:8] RB count, [16] compressed
0x084 + 0x40c         CAR_CP_MASK         RW S    0             [s] extended CP in subframe s
0x088 + 0x40c         CAR_FFT_SHIFT       RW S    0x352         [10:0] FFT stage shifts
0x08C + 0x40c         CAR_FFT_ADV         RW S    0             [6:0] FFT_ADV, stream samples
0x090 + 0x40c         CAR_NCO_FREQ        RW S    0             [31:0] NCO_FREQ
0x094 + 0x40c + 4a    CAR_GAIN (a)        RW S    0x8000        [15:0] gain of stream 2a + c, u1.15
0x0A4 + 0x40c         CAR_PRACH_CTRL      RW S    0             [0] enable, [3:1] format, [4] even frames
                                                                only, [25:16] subframe mask
0x0A8 + 0x40c         CAR_PRACH_NCO       RW S    0             [31:0] PRACH NCO word
0x0AC + 0x40c         CAR_PRACH_SHIFT     RW S    0             [10:0] PRACH FFT stage shifts
0x100 + 0x40r         RING_BASE_LO        RW P    0             [31:6] base bits [31:6], [5:0] read 0
0x104 + 0x40r         RING_BASE_HI        RW P    0             [7:0] base bits [39:32]
0x108 + 0x40r         RING_SLOTS          RW P    2             [10:0] SLOTS, values below 2 are stored as 2
                                                                and values above 1,024 as 1,024
0x10C + 0x40r         RING_SLOT_STRIDE    RW P    0             [19:6] SLOT_STRIDE bits [19:6], [5:0] read 0
0x110 + 0x40r         RING_BLOCK_STRIDE   RW P    0             [19:6] BLOCK_STRIDE bits [19:6], [5:0] read 0
0x114 + 0x40r         RING_PROD           RO      0             [9:0] PROD
0x118 + 0x40r         RING_CONS           RW      0             [9:0] CONS
0x11C + 0x40r         RING_CTRL           RW      0             [0] RUN, [1] CLEAR (reads 0)
0x120 + 0x40r         RING_STATUS         RO      0             [1:0] 0 stopped, 1 running, 2 stopping,
                                                                3 error
0x124 + 0x40r         RING_ERR_SLOT       RO      0             [9:0] slot of the last header write error
0x128 + 0x40r         RING_SEQ            RO      0             [31:0] slots produced since reset
0x200 + 4e            CNT (event e)       WC      0             [31:0] count of event e
0x280 + 0x10a         METER_POWER_LO      RO      \-            [31:0] power bits [31:0] of antenna a
0x284 + 0x10a         METER_POWER_HI      RO      \-            [15:0] power bits [47:32]
0x288 + 0x10a         METER_PEAK          WC      \-            [31:0] peak, write bit 0 to clear
0x28C + 0x10a         METER_CLIP          WC      \-            [31:0] clip count, write bit 0 to clear
====================  ==================  ======  ============  ==================================================

Every other address is unmapped. ADVANCE, SFN_INIT and the ring registers are
used as written, without a commit. The timer takes ADVANCE and SFN_INIT at the
lock.

Event bits (interrupt status bits 0 to 10 and counter index e): 0 pulse error,
1 cadence, 2 DDC saturation, 3 PRACH saturation, 4 FFT saturation, 5 packer
saturation, 6 overrun, 7 ring full, 8 slot size, 9 bus error, 10 PRACH skip.

Shadow and frame banks
~~~~~~~~~~~~~~~~~~~~~~

Registers marked S are shadowed. Software writes and reads the shadow, and the
units use the frame bank, which takes the whole shadow when the timer commits.
The timer commits at an uplink frame start while ``CTRL.COMMIT_REQ`` is set
(see Configuration commit).

- In the commit cycle k the frame bank takes the shadow as it reads in cycle
  k, and the units see the new bank from cycle k + 1. ``COMMIT_REQ`` reads 0
  from cycle k + 1 and ``IRQ_STATUS.COMMIT`` is set in cycle k + 1.
- A shadow write whose update cycle is k or earlier is in the new frame bank.
  A write whose handshake completes in cycle k misses this commit and waits
  for the next one.
- A ``COMMIT_REQ`` write whose handshake completes in cycle k stays pending
  after the commit.

A shadow register reads back as written, but two settings enter the frame
bank disabled, so that no unit acts on them:

- A carrier whose RB count is outside 6 to 100 enters with its enable at 0,
  whatever CAR_CTRL[0] holds. Such a carrier is treated as disabled by the
  whole block, and ``o_cfg.n_rb`` keeps the value as written.
- PRACH of a carrier whose format is above 4 enters with its enable at 0.

Commands
~~~~~~~~

- ``CTRL.COMMIT_REQ``: writing 1 sets it, writing 0 has no effect. It reads 1
  (and ``STATUS[1]`` is 1) until the commit clears it. A request stays pending
  across a relock.
- ``CTRL.RELOCK``: writing 1 gives one relock pulse to the timer in the update
  cycle. It always reads 0. ``STATUS[2]`` is 1 while the flush of the relock
  lasts.
- ``RING_CTRL.RUN`` and ``RING_CTRL.CLEAR``: see Ring registers.
- ``CNT``, ``METER_PEAK`` and ``METER_CLIP``: writing bit 0 = 1 clears the
  counter, or gives one clear pulse to that antenna's peak hold or clip
  counter in the update cycle.

Ring registers
~~~~~~~~~~~~~~

The ring registers are immediate. RING_PROD, RING_STATUS, RING_ERR_SLOT and
RING_SEQ show the write master's values.

- Placement. BASE_LO, BASE_HI, SLOTS, SLOT_STRIDE and BLOCK_STRIDE take a
  write only if the ring is STOPPED or in ERROR in the cycle of the write's
  later AW or W handshake. In any other state the write is ignored and
  returns OKAY, so software reads RING_STATUS before it moves a ring.
- RUN is a level. A write with bit 0 set (strobe 0 set) raises it, and the
  ring starts from STOPPED or ERROR at its current PROD. A write with bit 0
  clear lowers it, and a RUNNING ring stops as the Rings section describes,
  which also gives the effect of a write of 1 while the ring is STOPPING.
- When a ring enters ERROR, RUN reads 0 from the next cycle, and a write of
  RUN = 1 starts the ring again. A RUN write whose update cycle is that next
  cycle is overridden.
- CLEAR: a write with bit 1 set (strobe 0 set) while the ring is STOPPED or in
  ERROR in the cycle of the write's later handshake gives one clear pulse in
  the update cycle. The write master then clears PROD and RING_ERR_SLOT, and
  RING_CONS reads 0 from the update cycle. In any other state bit 1 does
  nothing. A write with both bits set clears the indices and starts the ring
  at PROD 0.
- CONS can be written at any time and is stored as written in [9:0]. Software
  keeps it below SLOTS. The write master compares it as it stands, so a value
  at or above SLOTS never matches the full check and the ring can then
  overwrite slots that software has not read.

Interrupts
~~~~~~~~~~

A status bit is set when its source occurs and stays set until software writes
1 to it. A set and a clear in the same cycle leave the bit set.

- Bits 0 to 10 are set when any unit raises that event bit. An event raised
  in cycle n sets the bit in cycle n + 2.
- The bus error bit (9) is also set in the cycle after the write master
  stops a ring on a header write error, whether or not the bus error event
  comes in the same cycle. This sets no counter.
- SF_DONE0 and SF_DONE1 are set in the cycle after the write master publishes
  the slot of a subframe's last received symbol of that carrier, and PRACH in
  the cycle after it publishes a PRACH slot.
- COMMIT is set in the cycle after the commit pulse, and LOCKED in the cycle
  after the timer's locked output rises.
- ``o_irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered once, so it
  follows a change of either register one cycle later.

Event counters
~~~~~~~~~~~~~~

Counter e counts event e of all eight units. In each cycle it adds the number
of units that raised the bit (0 to 8), and it stops at 2^32 - 1. An event
raised in cycle n is in the counter from cycle n + 2. A write with bit 0 set
clears the counter: with update cycle u, the counter reads the events of cycle
u - 2 from cycle u, so an increment in the clearing cycle is kept and all older
events are cleared.

Meters
~~~~~~

The meter registers show the ADC unit's per-antenna values directly, in the
layout of the downlink block's DAC meters. The 48-bit power is read in two
words that can come from different windows, so software reads HI, LO and HI
again and repeats if HI changed.
