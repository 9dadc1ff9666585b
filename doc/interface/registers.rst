The register file is an AXI4-Lite slave with a 12-bit byte address and 32-bit
data. Every register is one 32-bit word; address bits [1:0] are ignored and
``AWPROT`` and ``ARPROT`` are not checked. The C header ``include/tba_regs.h``
gives every offset and field below as a macro.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

- AW and W are independent. Either may come first, or both in the same
  cycle, and each is held by the slave until the other arrives. One write and
  one read are served at a time. ``AWREADY`` and ``WREADY`` are low from the
  handshake of their channel through the cycle of the B handshake, and
  ``ARREADY`` from the AR handshake through the cycle of the R handshake.
- Update cycle. A write takes effect in the cycle after the later of its AW
  and W handshakes: from that cycle the register reads the new value, its
  output to the other units shows it, and ``BVALID`` is high. Every rule
  below that names "the cycle the register updates" means this cycle, called
  u. Command pulses (relock, ring abort, tail doorbell, meter clears) are
  high in cycle u only.
- A read returns ``RVALID`` three cycles after the AR handshake. The value is
  taken in the cycle after the AR handshake.
- Byte strobes are honoured: a byte with its strobe low keeps its old value.
  A write-one command bit acts only if its byte strobe is set. A write with no
  strobe set is a legal write that changes nothing.
- A write to an unmapped address or to a read-only register returns SLVERR
  and changes nothing. A read of an unmapped address returns SLVERR with data
  0. Every other access returns OKAY. Bits outside a register's fields read 0
  and ignore writes.
- B and R wait for ``BREADY`` and ``RREADY`` as long as needed, with the
  response held stable.
- While ``i_rst_n`` is low every ready and valid output is low. In the first
  cycle after reset the readies are still low, and a transfer offered in that
  cycle is accepted in the second.

Shadow and frame banks
~~~~~~~~~~~~~~~~~~~~~~

Registers marked S in the map are shadowed. Software writes and reads the
shadow. The units use the frame bank, which takes the whole shadow apart from
the window and pulse tables when the timer pulses its commit. The tables reach
the units through the table load below.

- Software sets ``CTRL.COMMIT_REQ``. At the next record-time frame boundary
  the timer commits (cut-off and cycle in the timing section).
- In the commit cycle k the frame bank takes the shadow as it reads in cycle
  k, and the units see the new frame bank from cycle k + 1. ``COMMIT_REQ``
  reads 0 from k + 1 and ``IRQ_STATUS.COMMIT`` is set.
- A shadow write whose update cycle is k or earlier is in the new frame bank.
  A write whose handshake completes in cycle k (update cycle k + 1) misses
  this commit and waits for the next one.
- A ``COMMIT_REQ`` write whose handshake completes in cycle k stays pending
  after the commit (the set wins).
- After reset both banks hold the reset values of the map.

Table load
~~~~~~~~~~

After every commit the register file sends the window and pulse tables on
``o_tbl_wr`` (``tbl_wr_t``), one word per cycle, and the units write them into
their own pending banks. With the commit in cycle k:

- Word n (0 to 191) is on ``o_tbl_wr`` in cycle k + 2 + n with ``valid``
  high, so the load takes cycles k + 2 to k + 193.
- Words 0 to 63 are TBL_WIN0 taps 0 to 63, words 64 to 127 are TBL_WIN1 taps 0
  to 63 and words 128 to 191 are TBL_PULSE taps 0 to 63. ``last`` is high on
  tap 63 of each table.
- ``data`` is the value that the table register holds in cycle k: the
  window coefficient in [15:0] with [31:16] zero, or the pulse tap with I in
  [15:0] and Q in [31:16]. A table write whose update cycle is k or earlier is
  therefore in the load, as with the frame bank.
- Outside a load every field of ``o_tbl_wr`` is 0.

No table write (0x400 to 0x6FF) takes effect in cycles k + 1 to k + 193.
A table write whose later AW or W handshake completes in cycles k to k + 192
is held in the slave and takes effect in the cycle after the load ends,
k + 194 for a load that runs to its end, which is its update cycle
(``BVALID`` rises then, response OKAY). The load therefore always
sends the tables of the commit, and the held write goes into the next load.
Note that writes are served one at a time, so any write behind a held one
waits as well. Writes to other addresses and all reads are not held, and a
table read during the load returns the shadow value, which the load leaves
unchanged.

Special cases:

- A commit never falls inside a load. No commit follows a relock, the
  earliest new lock is FLUSH_DRAIN + 2 cycles after it, and its first commit
  comes at least 16 cycles after the lock. Commits are therefore at least
  1,042 cycles apart, against a load of 192 cycles.
- Reset stops a load. If ``i_rst_n`` goes low in cycle r, ``o_tbl_wr`` is 0
  from cycle r + 1, and the table then being sent never gets its ``last``. A write
  held by the load is lost with the reset, like any write in flight. No load
  follows reset, so the units get tables only after the first commit.

Register map
~~~~~~~~~~~~

Access: RW read-write, RO read-only (writes return SLVERR), W1C write one to
clear, WC write bit 0 to clear or command, S shadowed. Carrier registers sit
at ``0x080 + 0x40 c``, ring registers at ``0x100 + 0x20 c`` and meter
registers at ``0x200 + 0x10 a``.

====================  ===================  ======  ============  ==============================================
Offset                Name                 Access  Reset         Fields
====================  ===================  ======  ============  ==============================================
0x000                 ID                   RO      0x54424131    block identifier
0x004                 VERSION              RO      0x00010001    [31:16] major, [15:0] minor (release 1.1)
0x008                 CTRL                 RW      0             [0] COMMIT_REQ, [1] RELOCK
0x00C                 STATUS               RO      0             [0] locked, [1] commit pending, [2] flush busy
0x010                 IRQ_STATUS           W1C     0             [12:0] events, [13] COMMIT, [14] LOCKED,
                                                                 [15] RING0_IDLE, [16] RING1_IDLE
0x014                 IRQ_ENABLE           RW      0             [16:0] one enable per IRQ_STATUS bit
0x018                 ADVANCE              RW      0             [22:0] cycles, values above ADVANCE_MAX
                                                                 are stored as ADVANCE_MAX
0x01C                 DESC_LEAD            RW      16384         [16:0] cycles
0x020                 SFN_INIT             RW      0             [9:0] SFN of the first frame after a lock
0x024                 TIME                 RO      -             [31:0] output time
0x028                 FRAME_STATUS         RO      0             [9:0] SFN, [13:10] subframe of output time
0x040                 TDD_PATTERN          RW S    0             [2s+1:2s] type of subframe s: 0 D, 1 S,
                                                                 2 U, 3 treated as U
0x044                 DWPTS_NORM           RW S    6592          [14:0] DwPTS in Ts, normal CP
0x048                 DWPTS_EXT            RW S    7680          [14:0] DwPTS in Ts, extended CP
0x04C                 CFR_CTRL             RW S    3             [k] bypass of CFR stage k
0x050, 0x054          CFR_THRESH0/1        RW S    0x7FFF        [15:0] threshold of stage 0/1
0x058                 CFR_PULSE_LEN        RW S    1             [6:0] pulse taps, 1 to 64
0x05C                 METER_CTRL           RW S    10            [4:0] log2 of the power window
0x060                 ANT_DELAY            RW S    0             [8a+5:8a] delay of antenna a, samples
0x064                 CLIP_LEVEL           RW S    0x7FFF        [15:0] clip level
0x080 + 0x40c         CAR_CTRL             RW S    0x00006400    [0] enable, [14:8] RB count (reset 100)
0x084 + 0x40c         CAR_CP_MASK          RW S    0             [s] extended CP in subframe s
0x088 + 0x40c         CAR_FFT_SHIFT        RW S    0x2AD         [10:0] IFFT stage shifts (FFT_SHIFT_DEFAULT)
0x08C + 0x40c         CAR_WIN_LEN          RW S    0             [6:0] window length, 0 to 64
0x090 + 0x40c         CAR_NCO_FREQ         RW S    0             [31:0] NCO phase step
0x094 + 0x40c + 4a    CAR_GAIN (a)         RW S    0x8000        [15:0] gain of stream 2a + c, u1.15
0x100 + 0x20c         RING_BASE_LO         RW      0             [31:6] ring base bits [31:6], [5:0] read 0
0x104 + 0x20c         RING_BASE_HI         RW      0             [7:0] ring base bits [39:32]
0x108 + 0x20c         RING_SIZE            RW      0             [10:0] entries, 2 to 1024
0x10C + 0x20c         RING_HEAD            RO      0             [9:0] head index from the DMA
0x110 + 0x20c         RING_TAIL            RW      0             [9:0] tail index, doorbell
0x114 + 0x20c         RING_CTRL            RW      0             [0] enable, [1] abort (reads 0)
0x118 + 0x20c         RING_STATUS          RO      0             [1:0] 0 idle, 1 running, 2 aborting
0x180 + 4e            CNT (event e)        WC      0             [31:0] count of event e
0x200 + 0x10a         METER_POWER_LO       RO      -             [31:0] power bits [31:0] of antenna a
0x204 + 0x10a         METER_POWER_HI       RO      -             [15:0] power bits [47:32]
0x208 + 0x10a         METER_PEAK           WC      -             [31:0] peak, write bit 0 to clear
0x20C + 0x10a         METER_CLIP           WC      -             [31:0] clip count, write bit 0 to clear
0x400 + 0x100c + 4i   WIN (tap i)          RW S    0             [15:0] window coefficient i of carrier c,
                                                                 i = 0 to 63, u1.15, sent by the table load
0x600 + 4i            PULSE (tap i)        RW S    0             [31:0] CFR pulse tap i, I [15:0], Q [31:16],
                                                                 sent by the table load
====================  ===================  ======  ============  ==============================================

Every other address is unmapped. The values of ``ADVANCE``, ``DESC_LEAD``,
``SFN_INIT`` and the ring registers are used as written, without a commit;
RING_SIZE, CFR_PULSE_LEN and CAR_WIN_LEN are stored as written, and values
outside their stated ranges are not defined.

Event bits (interrupt status bits 0 to 12 and counter index e): 0 missing
descriptor, 1 late descriptor, 2 invalid descriptor, 3 grid late, 4 bus
error, 5 late symbol, 6 pulse error, 7 CFR skip, 8 IFFT saturation, 9 DUC
saturation, 10 mixer saturation, 11 CFR saturation, 12 DAC saturation.

Commands
~~~~~~~~

- ``CTRL.COMMIT_REQ``: writing 1 sets it, writing 0 has no effect. It reads 1
  (and ``STATUS[1]`` is 1) until the commit clears it.
- ``CTRL.RELOCK``: writing 1 gives one relock pulse to the timer in the update
  cycle. It always reads 0.
- ``STATUS[2]`` (flush busy) is 1 while the flush of a relock runs, the
  relock drain included. The next frame pulse locks the timer only once it
  reads 0 (see the timer's Relock section).
- ``RING_TAIL``: a write with strobe 0 or 1 set rings the doorbell of that
  ring in the update cycle, with the new tail index already on the DMA's
  input. The descriptors up to the new tail count as visible from that cycle.
- ``RING_CTRL``: bit 0 is the enable level. Writing 1 to bit 1 gives one abort
  pulse in the update cycle. Both need strobe 0.
- ``METER_PEAK`` and ``METER_CLIP``: writing bit 0 = 1 gives one clear pulse
  to that antenna's peak hold or clip counter in the update cycle.

Interrupts
~~~~~~~~~~

A status bit is set when its source occurs and stays set until software writes
1 to it. A set and a clear in the same cycle leave the bit set.

- Bits 0 to 12 are set when any unit raises that event bit. An event raised
  in cycle n sets the bit in cycle n + 2, so a clear whose update cycle is u
  keeps an event of cycle u - 2 and later and clears older ones.
- COMMIT is set in the cycle after the commit pulse.
- LOCKED is set in the cycle after the timer's locked output rises.
- RING0_IDLE and RING1_IDLE are set in the cycle after that ring's state
  changes from aborting to idle. A change from running to idle sets nothing.
- ``o_irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered once, so it
  follows a change of either register one cycle later.

Event counters
~~~~~~~~~~~~~~

Counter e counts event e of all nine units. In each cycle it adds the number
of units that raised the bit (0 to 9), and it stops at 2^32 - 1. An event
raised in cycle n is in the counter from cycle n + 2. A write with bit 0 set
(strobe 0 set) clears the counter: with update cycle u, the counter reads the
events of cycle u - 2 from cycle u, so an increment in the clearing cycle is
kept, and all older events are cleared.

Meters
~~~~~~

The meter registers show the DAC unit's per-antenna values directly. The
48-bit power is read in two words that can come from different windows, so
software reads HI, LO and HI again and repeats if HI changed.
