Touba-LPHY fronthaul build interface specification
====================================================

``tba_fh_top`` is the second build of the downlink block. It takes each OFDM
symbol's frequency-domain grid from a split 7.1 fronthaul stream, eCPRI IQ
data messages with the O-RAN U-plane layout, instead of reading it from DDR.
From the grid store to the DAC ports it is the same block as ``tba_top``, and
every rule of the interface specification of ``tba_top`` holds for it except
where this document replaces a rule. The replaced parts are the AXI4 master,
the descriptor rings and their registers, the descriptor and grid deadlines
of the errors table, and the DMA's event counters, which stay 0.

Ports
-----

``tba_fh_top`` has the ports of ``tba_top`` without the AXI4 master, and these:

================  ====  =====  ===================================================================
Port              Dir   Width  Meaning
================  ====  =====  ===================================================================
``i_fh_clk``      in    1      stream clock, asynchronous to ``i_clk``, at most 402.84 MHz
``i_fh_rst_n``    in    1      synchronous reset of the stream side, active low, the stream's ARESETn
``i_fh_tvalid``   in    1      a beat is on the port in this ``i_fh_clk`` cycle
``i_fh_tdata``    in    64     frame bytes, byte 0 of a beat in [7:0]
``i_fh_tkeep``    in    8      bit k set when byte k of the beat is part of the frame
``i_fh_tlast``    in    1      last beat of a frame
``i_fh_tuser``    in    1      with ``i_fh_tlast``: the MAC found a bad FCS or another receive error
================  ====  =====  ===================================================================

There is no TREADY. A MAC's receive path cannot pause, so the block takes a
beat in every ``i_fh_clk`` cycle with ``i_fh_tvalid`` high, except while
either reset is asserted. Byte 0 of a frame is ``i_fh_tdata[7:0]`` of its
first beat. Every beat but the last has all eight TKEEP bits set, and the
last beat's TKEEP is a run of one to eight ones from bit 0. A frame that
breaks either rule is corrupt. The MAC has removed the preamble and the
FCS. Beats of one frame may have idle cycles between them.

The stream clock is 156.25 MHz for 10 Gb/s Ethernet and 390.625 MHz for
25 Gb/s, and may be anything up to 402.84 MHz. Between two frames the line
carries at least 20 idle bytes (interframe gap and preamble), so at most
one beat in any ``i_fh_clk`` cycle and at most ``(L + 20) / 8`` beat times
per frame of L bytes are used.

Frame format
------------

A frame carries one eAxC (one stream) and one symbol, in one or more
sections. Every field is in network byte order, most significant bit first.
Offsets are in bytes from byte 0 of the frame. E is 14 for an untagged frame
and 18 for a frame with one 802.1Q tag.

=============  ======  ============================  ==================================================
Offset         Bytes   Field                         Check
=============  ======  ============================  ==================================================
0              6       destination MAC               equal to FH_MAC when FH_CTRL.MAC_CHECK is set
6              6       source MAC                    none
12             2       EtherType or TPID 0x8100      0x8100 starts a tag, else it must be 0xAEFE
14             2       TCI (tagged only)             VID in [11:0] equal to FH_VLAN when FH_CTRL.VLAN_CHECK is set
16             2       EtherType (tagged only)       0xAEFE
E              1       revision [7:4], C [0]         revision 1, C = 0, bits [3:1] ignored
E + 1          1       message type                  0 (IQ data)
E + 2          2       payload size P                bytes after the eCPRI common header
E + 4          2       PC_ID (eAxC ID)               matched in the eAxC table
E + 6          1       SEQ_ID sequence number        checked per stream
E + 7          1       E bit [7], subsequence [6:0]  E = 1, subsequence 0
E + 8          1       dataDirection [7],            1 (downlink), 1, 0
                       payloadVersion [6:4],
                       filterIndex [3:0]
E + 9          1       frameId                       SFN mod 256
E + 10         2       subframeId [15:12],           subframe below 10, slot 0, symbol below 14
                       slotId [11:6], symbolId [5:0]
E + 12         ...     sections                      below
=============  ======  ============================  ==================================================

Without the VLAN check a tag is optional and its TCI is ignored. With it, an
untagged frame fails the filter. A second tag (TPID 0x8100 again after the
first) fails the EtherType check.

Sections follow each other to the end of the payload. A section is a
4-byte header, a 2-byte compression header when sections carry it, and its
PRBs:

======  =====  ====================================================  ============================================
Offset  Bytes  Field                                                 Check
======  =====  ====================================================  ============================================
0       2      sectionId [15:4], rb [3], symInc [2], startPrbu       rb = 0, symInc = 0, sectionId not checked
               [9:8] in [1:0]
2       1      startPrbu [7:0]                                       below the symbol's RB count
3       1      numPrbu                                               0 means every PRB from startPrbu to the last
                                                                     of the carrier; startPrbu + count at most
                                                                     the RB count
4       1      udCompHdr: udIqWidth [7:4], udCompMeth [3:0]          (9, 1) or (0, 0), present when FH_COMP.HDR
5       1      reserved                                              ignored, present with udCompHdr
======  =====  ====================================================  ============================================

When sections do not carry udCompHdr, FH_COMP gives the width and method of
every section. Two forms are supported:

- Block floating point, udIqWidth 9 and udCompMeth 1: each PRB is a
  udCompParam byte (exponent e in [3:0], bits [7:4] ignored) and 27 bytes
  holding I0, Q0, I1, Q1 to I11, Q11 as 9-bit two's complement mantissas m,
  packed most significant bit first from bit 7 of the first byte. An
  exponent above 7 is a format error. The value is m x 2^e as an s2.13
  sample, which is exact in 16 bits for every m and e up to 7.
- Uncompressed, udIqWidth 0 (16 bits) and udCompMeth 0: each PRB is 48
  bytes holding I0, Q0 to I11, Q11 as 16-bit s2.13 values, most significant
  byte first.

RE k of a PRB is subcarrier k of its RB, lowest frequency first, and PRB p
of a carrier is RB p of the grid, as the DMA build numbers them. Any other
width or method is a format error.

The grid store keeps each RB as one 4-bit exponent and 24 nine-bit
mantissas. For a BFP PRB with exponent e, every value m x 2^e fits exponent
e with the store's rounding (v + 2^(e-1)) >> e giving m back, and a smaller
exponent that every value fits gives v exactly, because v is a multiple of
2^e. The store therefore picks an exponent of at most e and decodes exactly
the values the distributed unit sent. An uncompressed PRB is stored with the
rounding of the DMA build.

Frame length
~~~~~~~~~~~~

The frame length L is 8 times the number of beats before the last one plus
the TKEEP count of the last one. The eCPRI message ends at byte E + 4 + P.
L must equal E + 4 + P, except that a frame of exactly 60 bytes (the
Ethernet minimum) may end with padding after the message. P must be at least
12, so that the message holds the IQ and application headers and one
section header. A section whose header or PRBs would run past E + 4 + P, or
1 to 3 bytes left after the last section, make the frame corrupt. These two
are checked section by section in frames that are on time, since a section
of numPrbu 0 takes its length from the symbol's RB count. Frames longer than
9,216 bytes are corrupt. Such a frame is parsed to its end like any other and
commits nothing.

Outcome of a frame
------------------

Each frame that reaches the core side is counted in FH_RECEIVED and gets
exactly one outcome. The first rule of this list that applies decides it:

====  ==========================================================================  ===============
Step  Condition                                                                   Counter
====  ==========================================================================  ===============
1     the frame is cut by a FIFO overflow                                         FH_OVERFLOW
2     the frame is cut by a reset of the stream side                              FH_CORRUPT
3     FH_CTRL.ENABLE was clear at the frame's first beat, or cleared before its   none
      last, or a relock came while the frame was in progress on the core side
4     TUSER set on the last beat, a TKEEP rule broken, fewer than E + 4 bytes     FH_CORRUPT
5     destination MAC, VLAN or EtherType check fails                              FH_FILTERED
6     revision not 1, C bit set or message type not 0                             FH_UNSUPPORTED
7     L, P or the frame's size breaks a rule of the section above                 FH_CORRUPT
8     E bit clear or subsequence not 0                                            FH_UNSUPPORTED
9     PC_ID matches no valid eAxC table entry                                     FH_UNKNOWN
10    dataDirection, payloadVersion, filterIndex, subframeId, slotId or symbolId  FH_FORMAT
      out of range, or symbolId 12 or 13 in an extended-CP subframe of the
      stream's carrier (see Binding for the bank that decides)
11    the tag names no transmitted symbol                                         FH_NOT_TX
12    the tag is early, or late, against the stream's slot                        FH_EARLY, FH_LATE
13    in the first failing section: a field out of range, an unsupported width    FH_FORMAT,
      or method, or a BFP exponent above 7 (FH_FORMAT), or the section running    FH_CORRUPT
      past the payload or 1 to 3 bytes left after the last one (FH_CORRUPT)
14    the stream's bound symbol is sealed before the frame's last beat            FH_LATE
      is checked
15    otherwise: the frame commits                                                FH_ON_TIME
====  ==========================================================================  ===============

Only a frame of step 15 commits. Its PRBs set their written bits in the
slot, and every other frame leaves the slot's written mask as it found it.

A frame whose outcome is step 10 to 15 has its SEQ_ID checked: if the
stream has an expected number and SEQ_ID differs from it, FH_SEQUENCE counts
one. Either way the expected number becomes SEQ_ID + 1 mod 256. A stream has
no expected number after a reset of the core side (``i_rst_n``), after a
write to its eAxC table entry and after FH_CTRL.ENABLE rises. A reset of the
stream side alone keeps the expected numbers. The sequence check never drops a frame.

A PRB of a frame on time whose written bit is already set, or that appeared
earlier in the same frame, is not written again and counts one in
FH_DUPLICATE when it is refused, whether or not the frame commits later. A
frame whose only fault is such PRBs commits. A PRB refused because its
symbol is sealed, done or in error is no duplicate.

Within one section the checks go in byte order: a section header that does
not fit in the payload makes the frame corrupt, then the header's fields
are checked (FH_FORMAT), then PRBs running past the payload make it corrupt.
PRBs of a failing frame that came before its fault are written into the slot
but never marked written.

Symbols and the reception window
--------------------------------

The scheduler hands the ingress every transmitted symbol of each carrier
when it takes the symbol's record, LOOKAHEAD = 65,536 cycles before the
symbol's output start T, with its SFN, subframe, symbol, CP type and RB count
from the frame bank. A symbol is open from then until every stream of its
carrier has had its grid done or grid error.

Binding
~~~~~~~

Each stream has one grid slot. The slot is bound to exactly one symbol at a
time: from the slot's free, or the symbol's arrival if that is later, to the
slot's next free, it serves the oldest open symbol of its carrier that has
not had its grid done or grid error for that stream. The slot frees when the
IFFT has read the grid, when the symbol's job turns zero, and at a relock
flush. While a grid waits to be read, the slot is bound to nothing. A
symbol whose job turns zero before its grid done or grid error is over for
that stream: it gets no report, and its slot frees and binds to the next
symbol.

A frame is matched by its eAxC, which gives the stream, and by its tag
(frameId, subframeId, symbolId) against the stream's reference symbol,
which is the bound symbol, or else the oldest open symbol of the carrier
still to be done for the stream, or else the carrier's newest symbol since
the last flush. Tags compare exactly. Order uses frameId modulo 256: tag a
is ahead of tag b when (a.frameId - b.frameId) mod 256 is 1 to 127, or the
frameIds are equal and (subframeId, symbolId) of a is greater.

- A tag equal to the tag of an open symbol of the stream's carrier names a
  transmitted symbol with that symbol's own CP type, so it is never a
  format fault of symbolId 12 or 13 and never not transmitted. The frame
  bank changes LOOKAHEAD before a frame's output start, inside the window of
  the previous frame's last symbols, and this keeps such frames on time.
- Not transmitted: any other tag for which, under the frame bank in force
  when the header is checked, the stream's carrier is disabled, or the tag's
  subframe is uplink, or it is special and the symbol does not start inside
  DwPTS (symbol k of a normal-CP subframe starts at 2,192 k Ts, plus 16 Ts
  for k of 1 to 7 and 32 Ts for k of 8 to 13, since symbols 0 and 7 have the
  long CP; symbol k of an extended-CP subframe starts at 2,560 k Ts).
  Under that bank too, symbolId 12 or 13 of an extended-CP subframe is a
  format fault (step 10).
- On time: the tag equals the bound symbol's tag and that symbol is not
  sealed.
- Early: there is no reference symbol, or the tag is ahead of it, or it
  equals the reference symbol while the slot is not yet bound to it.
- Late: every other case, that is a tag behind the reference symbol, or
  equal to it once sealed, done or in error.

A symbol for which nothing is sent therefore never lends its slot to the
next one, and a duplicate of an old frame never lands in a slot bound to a
newer symbol.

Seal and grid done
~~~~~~~~~~~~~~~~~~

PRBs are written into the slot as they arrive and marked pending. The
pending marks join the slot's written mask when the frame commits. The grid
store reads an RB whose written bit is clear as zero, so a frame that does
not commit leaves zeros, never its own or stale data.

A symbol is complete when every RB below its RB count is written, and the
ingress reports its grid done once the beats of its last PRB are in the grid
store, a few cycles after they were taken. At output time T - SEAL_LEAD, with
SEAL_LEAD = 21,600 cycles (96 cycles ahead of the grid deadline T -
GRID_LEAD), the symbol is sealed on every stream of its carrier:

- a stream with at least one RB written reports grid done, and its other RBs
  read zero, which is how a unit that sends only the scheduled PRBs is served;
- a stream with none reports a grid error: its job turns zero, FH_MISSING
  counts one and IRQ_STATUS bit 15 is set.

No PRB is written into a slot after its grid done, grid error or seal. A
frame still arriving at its symbol's seal commits nothing and writes nothing
from the seal on. A written mask clears only when its slot frees.

Reception window
~~~~~~~~~~~~~~~~

The window is where a frame is certain to be on time. Its edges follow from
the schedule, in output time T of the symbol:

- Opening: the slot frees when the IFFT has read the stream's previous
  symbol. That job is taken by the grid store by T_prev - START_LEAD
  (4,384), may wait in the store's one-job queue for up to 2,048 cycles and
  reads 2,048 bins, so the slot frees by T_prev - 4,384 + 4,098 =
  T_prev - 286 including the registers on the way. The shortest symbol is
  2,192 Ts = 35,072 cycles, so the slot is bound by T - 35,358.
- Closing: the last beat of a frame must be checked by the seal at
  T - 21,600. The ingress takes at most 200 cycles from a beat at the port to
  its check, the FIFO backlog included, so a frame is on time if its last
  beat is at the port by T - 21,800.

A frame whose beats all reach the stream port between T - 35,358 and
T - 21,800 is on time. In DAC-port time D = T + L_OUT of antenna delay 0 this
is D - 35,867 to D - 22,309, a window of 13,558 cycles (27.6 us). Frames that
arrive earlier are on time whenever the slot is already free and the symbol
open, which is usual when the unit sends a whole symbol at once. Frames of a
symbol sent before its record, LOOKAHEAD before T, are always early. At
25 Gb/s, a whole symbol time of both carriers at 100 RBs, uncompressed (8
streams of 100 PRBs in frames of up to 1,500 bytes, about 40,000 bytes on
the line), takes about 13 us.

Stream FIFO
-----------

Beats cross from ``i_fh_clk`` to ``i_clk`` through an asynchronous FIFO of 32
entries. The core side takes one entry in every cycle except when it stalls:
while the entry ends a PRB whose section waits for the frame's tag verdict,
while the PRB before it has not yet left for the PRB unit (the grid store's
write port holds a beat at most one cycle in six), and while a frame's end
waits for its verdict or its section check. A PRB of 28 bytes brings 3.5 entries and
leaves as 3 grid beats, a PRB of 48 bytes 6 entries and 3 beats.

The depth follows from minimum frames at 402.84 MHz, where an entry arrives
at most every 1.22 core cycles. A minimum frame of 60 bytes with its 20 idle
bytes takes 10 beat times, 12.2 core cycles. The core side judges one frame
at a time, and from the verdict of a one-PRB frame to the verdict of the
next it needs 12 cycles. It therefore gains 0.2 cycles per minimum frame,
and a stall of k cycles beyond these takes about 5k minimum frames to work
off. A run of BFP PRBs needs 3.5 entries and 3 beats in 4 core cycles
against 4.27 of arrival, so the backlog does not grow over a run either.

The figures are measured with every entry waiting (``tb_fh_chain:service``,
12.00 cycles per minimum frame). At 402.84 MHz the largest backlog of
minimum frames is 1 entry (``tb_fh_chain:rate_402``, 3,200 frames of eight
streams, and ``tb_fh_parse:rate_402``). With a verdict 4 cycles late and
the PRB unit not ready for 4 cycles on three frames in a row every 50
frames it is 8 entries (``tb_fh_parse:rate_402_stall``), which leaves the
32 entries a margin of four.

An overflow can only come from a stream beyond the specified rate. The beat
that finds the FIFO full and the rest of its frame are dropped, a cut mark
follows as soon as there is room, and the frame commits nothing. Frames that
start while the mark waits for room are lost and counted nowhere. FH_OVERFLOW
counts one for each cut mark, and IRQ_STATUS bit 16 is set.

Resets
------

``i_fh_rst_n`` resets the stream side alone and ``i_rst_n`` the core side and
the rest of the block. Each reset must stay asserted for at least 8 cycles
of the slower clock. Each side learns of the other side's reset through a
synchronizer.

- No beat is taken while either reset is asserted. After the later of the
  two resets ends, each side waits until it has seen the other side run,
  which takes at most 8 cycles of each clock. A frame whose first beat comes
  before that is dropped whole and not counted.
- While either reset is asserted, the FIFO's pointers on both sides are held
  at zero, so they never disagree after a reset of one side. The side that
  is not in reset learns of the other side's reset two or three of its own
  cycles after it starts, and stops taking or reading beats from then on.
- A frame cut by a reset of the stream side reaches the core side as a cut
  mark and counts in FH_CORRUPT. A frame cut by a reset of the core side is
  lost with the core side's state.
- ``i_fh_rst_n`` is the stream's ARESETn, so the MAC's receive path is reset
  with it and the first beat after it ends starts a frame. After a reset of
  the core side alone, the stream side keeps track of frame boundaries and
  takes the first frame that starts after both sides see both resets ended.

A frame that starts in the first ``i_fh_clk`` cycle after a reset ends is
therefore dropped, and the first frame that starts 8 cycles of each clock
after the reset is taken. The interface specification of ``tba_top`` gives
the rest of the core reset.

Flush and disable
-----------------

A relock flushes the ingress with the rest of the block: the frame in
progress commits nothing, every open symbol and mask clears, and every slot
frees. A frame in progress on the core side at the relock commits nothing and
is counted in no outcome counter. Every later frame, also one that starts
during the flush, is judged against the new lock, so it is early, or not
transmitted, until the new lock is reached.

Clearing FH_CTRL.ENABLE stops the intake only. The frame in progress commits
nothing, later frames are counted in FH_RECEIVED and dropped, symbols keep
their masks and are sealed as usual. Setting it again takes the frames that
start after the write.

Registers
---------

The common registers keep their offsets and meaning. In the fronthaul build
``ID`` reads 0x54424146, where the DMA build reads 0x54424131, so bits [7:0]
tell software which ingress it has. The fronthaul page replaces the ring
registers at 0x100 to 0x17F, so the ring registers do not exist in this
build. Every word of 0x100 to 0x17F not listed below answers SLVERR, and so
does a write to a read-only word. In the DMA build, the words of this page
that are not ring registers answer SLVERR. ``DESC_LEAD`` keeps its register and
has no effect. IRQ_STATUS bits 15 and 16, the ring-idle bits of the DMA
build, are FH_MISSING and FH_OVERFLOW set bits here, and IRQ_ENABLE bits 15
and 16 enable them.

Settings of the page take effect immediately and are taken by a frame at its
first beat, so a frame sees one consistent set. They can be written while
the ingress runs, to bring up a carrier while the other one is on air.

===============  ===============  ======  =========  ==========================================================
Offset           Name             Access  Reset      Fields
===============  ===============  ======  =========  ==========================================================
0x100            FH_CTRL          RW      0          [0] ENABLE, [1] MAC_CHECK, [2] VLAN_CHECK
0x104            FH_MAC_LO        RW      0          address bytes 2 to 5, byte 2 in [31:24], byte 5 in [7:0]
0x108            FH_MAC_HI        RW      0          address bytes 0 and 1, byte 0 in [15:8], byte 1 in [7:0]
0x10C            FH_VLAN          RW      0          [11:0] VLAN ID
0x110            FH_COMP          RW      0x100      [3:0] udCompMeth, [7:4] udIqWidth, [8] HDR: sections carry
                                                     udCompHdr
0x114            FH_EAXC_MASK     RW      0xFFFF     [15:0] compare mask of the eAxC table
0x118            FH_STATUS        RO      0          [0] intake running: enabled, both sides out of reset
0x120 + 4s       FH_EAXC (s)      RW      0          [15:0] eAxC ID of stream s, [16] valid
0x140 + 4k       FH counter k     WC      0          [31:0] count, write bit 0 = 1 to clear
===============  ===============  ======  =========  ==========================================================

Stream s is 2a + c for antenna a and carrier c. A frame's PC_ID matches entry
s when the entry is valid and ``(PC_ID & mask) == (eAxC & mask)``. If several
entries match, the lowest s wins.

The counters are 32 bits, saturate at 2^32 - 1, and clear as the event
counters at 0x180 do (a count and a clear in the same cycle leave 1):

===  ==============  ==============================================================
k    Name            Counts
===  ==============  ==============================================================
0    FH_RECEIVED     frames whose first beat reached the core side
1    FH_ON_TIME      frames that committed
2    FH_EARLY        frames dropped as early
3    FH_LATE         frames dropped as late, or cut by their symbol's seal
4    FH_NOT_TX       frames for no transmitted symbol
5    FH_CORRUPT      frames with TUSER, a length or TKEEP fault, or cut by a stream reset
6    FH_FILTERED     frames failing the MAC, VLAN or EtherType check
7    FH_UNKNOWN      frames with an eAxC not in the table
8    FH_UNSUPPORTED  frames of another eCPRI revision, message type, or with C, E or
                     subsequence not as required
9    FH_FORMAT       frames with an O-RAN or section field out of range
10   FH_SEQUENCE     frames whose SEQ_ID was not the next of their stream
11   FH_DUPLICATE    PRBs not written again
12   FH_MISSING      stream symbols sealed with no PRB written (zero symbols)
13   FH_OVERFLOW     cut marks written after the FIFO was full
===  ==============  ==============================================================

Apart from overflow cut marks without a frame in progress, FH_RECEIVED equals
the sum of counters 1 to 9 and 13 plus the frames of step 3.

Timing
------

``i_fh_clk`` is constrained at 402.84 MHz. The FIFO's gray pointers and the
reset synchronizers cross through the synchronizer wrapper, and the FIFO
entries are read from a two-clock flop array into ``i_clk`` registers. All
three kinds of path are held to one ``i_clk`` period by a maximum delay. An
entry is read no earlier than two ``i_clk`` edges after its pointer moves.
