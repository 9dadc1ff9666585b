Touba-LPHY fronthaul build verification plan
=============================================

The fronthaul build ``tba_fh_top`` is the downlink core ``tba_dl_core`` behind
an ingress of five units: the stream FIFO ``tba_fh_cdc``, the parser
``tba_fh_parse``, the PRB unit ``tba_fh_prb``, the symbol unit ``tba_fh_sym``
and the register page ``tba_fh_regs``. The core is checked by the downlink
block's plan (``doc/verification.rst``). This plan covers the ingress and the
build as a whole.

Expected values come from the fronthaul interface specification
(``doc/fh_interface.rst``) through models written apart from the RTL. Each
unit testbench has a model of its unit's part of the specification. The
top-level testbench has a transaction-level model of the outcome of each
frame and of the written RBs of each stream symbol, and hands the grids to
the reference model and the NumPy sample model of the DMA build, which then
check the DAC ports as in ``tb_top``.

We verify the build with:

- four unit testbenches, ``tb_fh_cdc``, ``tb_fh_parse``, ``tb_fh_prb`` and
  ``tb_fh_sym``, self-checking, on fixed seeds, and ``tb_fh_chain``, which
  runs the parser, the PRB unit and the symbol unit together on 3,200
  minimum frames of eight streams at 402.84 MHz (with and without grid
  stalls) and measures their cycles per frame with every entry waiting
- two checkers bound into ``tba_fh_cdc`` and ``tba_fh_sym`` in their unit
  testbenches, which state the properties of the proofs in simulation
- two bounded SymbiYosys proofs, ``formal/fh_cdc.sby`` and
  ``formal/fh_sym.sby``
- the top-level testbench ``tb_fh_top`` in ``dv/fhtop``
- mutant rows M48 to M60.

All runs of the lists below run in both simulators with assertions on,
the concurrent assertions at the end of each ingress module included. The
landing lists (``.tests``) run in CI, and ``make regress`` adds the release
list of ``tb_fh_top`` (``tb_fh_top.release``). The unit testbenches have no
release list.

Top-level testbench
-------------------

``tb_fh_top`` instantiates ``tba_fh_top`` and reuses the classes of
``dv/top``: the AXI4-Lite driver, the software model that writes the
configuration and draws each symbol's grid, the frame pulse model, the DAC
monitor, the reference model, the scoreboard and the capture writer. The
DDR model sees an idle bus, since the build has no AXI4 master. The
fronthaul parts are these:

- ``tba_fh_du``, the distributed unit. For each transmitted symbol it takes
  the grids the software model would have put in DDR, splits each stream
  symbol into frames of up to 1,500 or 9,000 bytes with one to three
  sections, BFP or uncompressed by section, and queues a carrier symbol's
  frames at a random cycle inside the reception window (T - 35,358 to
  T - 21,800), early enough that the frames of both carriers fit before it
  closes. A BFP PRB takes the smallest exponent whose rounded mantissas fit
  9 bits, as a unit would choose it. A test hook can add, drop or spoil
  frames of each carrier symbol.
- ``tba_fh_driver``, which drives the frames on the stream port in order of
  their earliest cycle, at most one beat per cycle and with (L + 20) / 8
  beat times per frame of L bytes. Above 390.7 MHz it leaves about 3 % of
  the cycles inside frames idle to keep to 25 Gb/s. It numbers SEQ_ID per
  stream, drives stream resets and TKEEP faults, and notes for each frame
  the cycles of its first and last beats and how many stream and core
  cycles passed since the last reset ended.
- ``tba_fh_model``, the transaction-level model (below).
- ``tba_fh_coverage``, the cover bins of the fronthaul build.
- ``tba_fh_regmap``, the register page test.

Port checks in ``tb_fh_top.sv`` fail a run if the driver breaks a stream
rule it did not mean to break: a beat during a stream reset, TKEEP not all
ones before the last beat, a last TKEEP that is not a run from bit 0, TUSER
before the last beat, or unknown control bits. AXI4-Lite ready and valid
and the DAC valid must be low in reset.

Outcome model
~~~~~~~~~~~~~

The model judges each frame once its last beat is 300 cycles old (the
longest time from a beat at the port to its check, with margin), by the
outcome table of the specification in step order. It keeps the frame bank
in force, the open symbols, the expected SEQ_ID of each stream, and the
written mask and values of each stream symbol. Section checks run only for
frames on time, in byte order within a section. A header that does not fit
is FH_CORRUPT, then the fields are checked (FH_FORMAT), then PRBs past the
payload are FH_CORRUPT. A committed frame writes its PRBs into the stream
symbol, and a PRB already written or repeated in the frame counts in
FH_DUPLICATE. A tag equal to an open symbol is judged as that symbol, and
any other tag by the bank in force.

The model refuses to judge a frame whose outcome depends on the exact cycle
at which the block checks it, and counts a stimulus error, which fails the
run. These are frames whose tag verdict differs between 20 cycles before
their first beat and 300 cycles after it (at a window edge, a record, a
seal or a bank change), frames checked about when a relock flush comes or
too close to the commit that completed their symbol, and frames that start
after the first stream cycle that follows a reset but within 8 stream
cycles or 9 core cycles of its end. A frame that starts in the first
stream cycle after a reset is dropped and not counted, and a frame cut by
a core reset is lost.

A transmitted symbol is settled once it is sealed. Each
stream gets the decoded values of its written RBs and zeros elsewhere, and
a stream with no RB written becomes a zero symbol that counts in
FH_MISSING. The settled symbols go to the reference model of the DMA build
(with its descriptor match left out), so the scoreboard checks the symbol
list and timing at the DAC ports, and the capture carries the grids that
the fronthaul model predicts. A PRB written wrongly, a written bit set for
a frame that did not commit, or a written bit missing therefore shows as a
sample error in ``check_accuracy.py`` or ``check_stream.py``.

Checks of a run
~~~~~~~~~~~~~~~

Every run starts with a core reset and reads ID in the first cycle after
it. At each check point the testbench holds the port, waits for the port to be
idle, waits until no seal is near, judges the frames sent and settles the
sealed symbols. It then reads the 14 fronthaul counters and compares
each with the model, checks that IRQ_STATUS bits 15 and 16 are set exactly
when FH_MISSING and FH_OVERFLOW are above zero and that ``o_irq`` follows
them, and that FH_STATUS bit 0 equals ENABLE. The end of a run then does
what ``tb_top`` does: the DMA build's event counters against the reference
model, STATUS and ID (0x54424146), and the scoreboard's symbol and sample
checks. The runner's post-run step is ``check_accuracy.py`` on the capture,
or ``check_stream.py`` piece by piece for the frame-long runs, as described
in the downlink plan.

Test plan
~~~~~~~~~

Each run draws the stream clock from the choices given unless the line sets
``+fh_mhz``. The runs with ``@post`` end with ``check_accuracy.py``, those
with ``@stream`` with ``check_stream.py``. Lines of the release list are
marked as such.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Run
     - What it checks
   * - ``smoke``
     - 156.25, 390.625 or 402.84 MHz. Carrier 0 at 100 RBs, carrier 1 on or off
       at random with 25 RBs, NCO words drawn at random. The unit's eAxC IDs
       take random low four bits and match the table under FH_EAXC_MASK
       0xFFF0. Sections mix BFP and uncompressed, RBs 0 to 7 need BFP
       exponents 0 to 7, antenna 1 repeats antenna 0's grid and antenna 2
       sends zeros.
   * - ``full_accuracy``
     - 390.625 or 402.84 MHz. Both carriers at 100 RBs on NCO words
       0xF0000000 and 0x10000000, subframe 0 of
       carrier 0 in extended CP, a window of 32 on carrier 1, random QAM
       orders, VLAN tag present or not, mixed sections.
   * - ``full_load_short``
     - All eight streams at 100 RBs for 600,000 cycles at 390.625 MHz,
       random CP masks, window lengths, gains and antenna delays, frames of
       up to 1,500 or 9,000 bytes with no idle cycle inside them. Every
       counter but FH_RECEIVED and FH_ON_TIME must stay 0 (no overflow at
       the line rate), and every transmitted symbol must be settled.
   * - ``err_frame``
     - Carrier 0 alone at 25 RBs, TDD with DwPTS of 6,592 Ts and an
       extended-CP subframe 5, MAC and VLAN checks on. Each carrier 0
       symbol gets up to four spoiled frames ahead of its good ones, one of
       each of 29 kinds: TUSER, a short middle TKEEP, a last TKEEP that is
       not a run, a frame cut to 16 bytes, P two too large, four bytes of
       padding past the message, P below 12, a frame above 9,216 bytes,
       destination MAC, VLAN ID, untagged, EtherType 0x88F7, a second tag,
       an unknown eAxC, revision 2, C bit, message type 2, E bit clear,
       subsequence 1, uplink direction, payloadVersion 2, filterIndex 1,
       subframe 10, slot 1, symbol 14, symbol 12 of the extended-CP
       subframe, an uplink subframe, a symbol past DwPTS and the eAxC of
       the disabled carrier. The run fails unless every kind was sent.
   * - ``err_section``
     - Carrier 0 alone at 50 RBs. Spoiled frames go first in the window, so
       they are on time. Each has a good section of RBs 0 to 3 and then a
       second section with numPrbu above the PRBs sent, 1 to 3 trailing bytes,
       rb set, symInc set, startPrbu at the RB count, startPrbu + numPrbu above
       it, udIqWidth 8, udCompMeth 2, a BFP exponent of 8, udIqWidth 0 with
       method 1, or numPrbu 0 with one PRB too few. The good frames that follow
       send RBs 0 to 3 again, so FH_DUPLICATE catches a failing frame's PRBs
       that were marked written. The run fails unless all 11 kinds were sent.
   * - ``err_time``
     - SFN_INIT 255, carrier 0 at 25 RBs, seven cases, one per symbol. A
       frame repeating three of its own PRBs commits and counts
       FH_DUPLICATE, beside frames tagged frameId 0 (early across the
       wrap) and 254 (late). A SEQ_ID gap comes with an extra frame whose
       ten PRBs the good frames send again. A stream sends nothing for a
       symbol and sends the next symbol's frames before its seal (early,
       and a zero symbol). Then a copy of an old frame after its slot freed
       (late), frames of the symbol four ahead before its record (early),
       frames of the previous symbol after its seal (late), and a frame
       after the stream's symbol was completed (late).
   * - ``overflow``
     - 390.625 MHz. In the window of a symbol whose stream 4 the unit left
       empty, the stream clock goes to 600 MHz with no interframe gap for a
       frame of stream 2 with 220 uncompressed PRBs, followed at once by a good
       frame of stream 4. The first is cut by the overflow (FH_OVERFLOW,
       IRQ_STATUS bit 16) and the second commits.
   * - ``disable``
     - 156.25 MHz, carrier 0. ENABLE is cleared 800 cycles into a long
       frame (counted in FH_RECEIVED alone), a symbol's frames all come
       while it is clear (a zero symbol on every stream), and ENABLE is set
       again after that symbol's window. Then CTRL.RELOCK comes 300 cycles
       into another long frame. The frame counts in FH_RECEIVED alone, the
       flush must end within 20,000 cycles, and a frame sent after it finds
       no reference symbol and is early.
   * - ``resets``
     - 390.625 or 402.84 MHz, both carriers at 50 RBs. A stream reset in
       the middle of a frame (FH_CORRUPT) and a frame of another stream
       that commits. A stream reset followed by a frame in its first stream
       cycle (dropped and not counted) and a frame with a SEQ_ID jump
       (FH_SEQUENCE, since a stream reset keeps the expected numbers).
       Counters and samples of this lock are checked. Then a core reset in
       the middle of a long frame (lost), and a core reset followed by a
       frame in the first stream cycle (dropped) and another frame, which
       is taken and, ENABLE being clear after the reset, counted in
       FH_RECEIVED alone. A second lock with traffic on every stream ends
       the run.
   * - ``bringup``
     - 390.625 MHz. Carrier 1 is enabled with invalid eAxC entries, so its
       symbols are zero symbols. Software writes its entries while carrier
       0 runs, and the unit starts carrier 1 then. Later the
       intake is disabled for 30,000 cycles and enabled again.
   * - ``seal_cut``
     - A long frame of stream 0 whose header is checked before its
       symbol's seal and whose last beat comes after it, at 156.25 MHz and
       at 390.625 MHz. Stream 0 sends nothing else for these symbols, so
       the frame must count FH_LATE and leave zeros (FH_MISSING).
   * - ``tdd_ext``
     - Subframe 0 special with DwPTS of 13,168 Ts (12,800 Ts with extended
       CP), carrier 0 at 75 RBs, carrier 1 at 100 RBs in extended CP in
       subframe 0. After each transmitted symbol comes a frame for the next
       symbol when that one lies past DwPTS (FH_NOT_TX), and carrier 1 gets
       a frame tagged symbol 12.
   * - ``sched_only``
     - Carriers at 100 and 15 RBs. The unit sends a random run of each
       stream symbol's RBs, and the rest must read zero.
   * - ``regmap``
     - The page against its table: ID and VERSION, reset values, all ones,
       a pattern and each byte strobe on every RW word, a write to
       FH_STATUS and both accesses to 0x11C, 0x178 and 0x17C answer SLVERR
       and change nothing, DESC_LEAD keeps its value, FH_STATUS reads 1
       once ENABLE is set, four frames with an unknown eAxC count 4 in
       FH_RECEIVED and FH_UNKNOWN and 0 elsewhere, a counter clears only
       when bit 0 is written with its byte strobe and leaves the other
       counters, IRQ_STATUS bits 15 and 16 stay clear and their enables are
       plain bits, and a second reset brings every word back.
   * - ``min_frames``, ``min_frames_402``, ``min_frames_2prb`` to
       ``min_frames_4prb``
     - Both carriers at 100 RBs, BFP with udCompHdr, symbols 0 to 13 of
       subframe 0, each symbol's 800 frames of one PRB (60 bytes) back to
       back at the minimum gap from the opening of its window, at
       390.625 MHz and 402.84 MHz, and frames of 2, 3 and 4 PRBs at
       390.625 MHz. No overflow, FH_RECEIVED and FH_ON_TIME equal to the
       frames sent, every other counter 0, no interrupt, and every symbol
       against the model.
   * - ``reset_on_cadence``
     - A reset in each of the four cycles of the DAC cadence (the first with
       ``o_dac_valid`` due). Every ready and valid output is low in every
       reset cycle, a register write and read offered in the first cycle
       after the reset are served, a frame in that cycle is dropped, and a
       later lock with traffic passes the full checks.
   * - ``smoke_s2``, ``full_accuracy_s2``, ``full_load_short_s2``,
       ``err_frame_s2``, ``err_section_s2``, ``err_time_s2``,
       ``overflow_s2``, ``disable_s2``, ``resets_s2``, ``bringup_s2``,
       ``seal_cut_s2``, ``tdd_ext_s2``, ``sched_only_s2``, ``regmap_s2``
     - Release list. The landing cases again with seeds 101 to 116.
       ``full_load_short_s2`` runs 1,000,000 cycles at 402.84 MHz, and
       ``resets_s2`` draws its stream clock.
   * - ``rb_change_wrap``
     - Release list. Full load from SFN 255 into SFN 0, with a new frame
       bank committed for SFN 0 (new CP masks, carrier 1 from 100 to 50
       RBs), so frameId wraps and the RB count changes under traffic.
   * - ``full_load20``
     - Release list. 20 frames at full load at 390.625 MHz with new CP
       masks in the bank of each frame.
   * - ``tdd_dwpts4``
     - Release list. Four frames at full load in TDD (D S U U D D S U U D)
       with a DwPTS drawn anew for every frame.
   * - ``slow_bfp4``
     - Release list. Four frames at full load at 156.25 MHz, all sections
       BFP, since uncompressed PRBs of eight streams do not fit 10 Gb/s.

The runs under a frame last 160,000 to 1,000,000 cycles from the lock and
keep one frame bank. The frame-long runs of the release list commit a new
bank for each frame after the first, written 20,000 cycles after the
previous frame start. Runs longer than two million cycles keep no capture
and check the samples on the fly.

The cover bins of the build are covergroups of ``tba_fh_coverage``, sampled
by the model:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_fh_frame``
     - each frame judged
     - each outcome counter, step 3 (intake off) and a frame dropped
       before FH_RECEIVED, each tag verdict, a frame cut by its seal, a
       SEQ_ID gap and a frame with duplicate PRBs
   * - ``cg_fh_commit``
     - each committed frame
     - untagged and tagged frames, stream clocks of 156.25, 390.625 and
       402.84 MHz, and lengths up to 1,500 and up to 9,000 bytes
   * - ``cg_fh_prb``
     - each section of a committed frame
     - BFP exponents 0 to 7, uncompressed
   * - ``cg_fh_symbol``
     - each stream symbol at its seal
     - no RB, some RBs and all RBs written

``dv/cover_points.txt`` lists each of these bins with the landing runs that
must reach it in their own data.

``make coverage`` counts the fronthaul build as a third block, beside the
downlink and receive blocks, with the same target of 90 % of lines and of
branches. Its data comes from ``tb_fh_top`` and from every testbench that
compiles a file of the ingress list ``rtl/tba_fh_ingress.f``, that is the
four unit testbenches and ``tb_fh_chain``. The shared core counts here through its instance in
``tb_fh_top``.

What the top-level testbench does not check:

- The bound checkers of ``tba_fh_cdc`` and ``tba_fh_sym`` are not bound in
  ``tb_fh_top``. Only the RTL's own assertions run there.
- The exact cycle of any verdict. The model refuses frames whose outcome
  depends on where the check falls (window edges, records, seals, bank
  changes, relock flushes, the commit that completes a symbol), so those
  edges are left to ``tb_fh_sym`` and the symbol unit proof.
- The reset edge itself. Apart from the frame in the first stream cycle, no
  frame starts within 8 stream cycles or 9 core cycles of a reset's end,
  so the point after which the specification says a frame is taken (8
  cycles of each clock) is checked with a margin of about one cycle.
- Duplicate PRBs of a frame that later fails a section check or is cut by
  its seal. The model counts FH_DUPLICATE only for frames that commit,
  while the specification counts a PRB when it is refused, whether or not
  the frame commits. No run sends such a frame, so the two readings never
  meet.
- A section with both a field fault and too few bytes, since every spoiled
  section has one fault. The byte order between the checks is modelled,
  and ``tb_fh_parse:fields_sect`` sends such sections.
- Minimum frames back to back through the whole ingress. The FIFO's fill
  is not measured, and the stall budget of the Stream FIFO section is
  checked only as no overflow in the full-load runs, whose frames are up to
  1,500 or 9,000 bytes long.
- Frames that start while an overflow mark waits for room. The only
  overflow run exceeds the specified rate, as an overflow must.
- Counter saturation at 2^32 - 1 and a count in the cycle of a clear. The
  RTL asserts saturation, but no run counts that far.

Unit testbenches
----------------

Each unit testbench drives its unit from models of its neighbours and
compares it with a model of its part of the specification, on directed
and random cases. Each ends with ``RESULT: PASS`` only if
no check failed and its own end conditions hold.

Stream FIFO
~~~~~~~~~~~

``tb_fh_cdc`` runs ``tba_fh_cdc`` at its full depth of 32 entries with the
core clock at 491.52 MHz and a stream clock of a random phase, with the
checker ``tba_fh_cdc_sva`` bound. It sends 1,500 frames of up to 40 beats by
default, with idle cycles inside frames and gaps of 3 to 12 cycles between
them, and holds the core side's ready low in random runs. Inside a stream
reset it drives beats marked as garbage on the port. Resets come in the
middle of frames, 2 to 6 us apart, and last 8 cycles of the slower clock or
a random length up to four times that.

Each delivered beat must equal the beat sent, frames must arrive in order and
whole, and no garbage beat may reach the core side. A frame missing on the core
side must be explained by a reset or, outside the full-rate runs, by an
overflow mark. An overflow mark must be empty and come only when the FIFO held
32 entries, counting the reads the stream side could have seen (3 core and 4
stream periods). A reset mark must close a frame in progress that a stream
reset cut, and it must be the next entry once the core side has seen that
reset. ``o_running`` must be low from the time a reset can have been seen until
it ends, and high once 8 periods of each clock have passed after the later
reset ended. The output must hold while ready is low, be low in reset and never
be unknown. At the end no frame may be left open, at least one frame must have
arrived whole, an overflow run must overflow and deliver a whole frame after
it, and a reset run must have reset.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - What it checks
   * - ``fh156_stall``
     - 156.25 MHz, ready low in 10 % of the cycles
   * - ``fh390_stall``
     - 390.625 MHz, ready low in 8 % of the cycles
   * - ``fh402_full_rate``
     - 402.84 MHz with ready always high, no idle cycle inside frames and a
       gap of 3 cycles. No frame may be lost and no overflow mark written
   * - ``fh390_full_rate_long``
     - the same at 390.625 MHz with 300 frames of up to 188 beats
   * - ``random_clock_a``
     - a stream clock drawn between 156.25 and 402.84 MHz, 10 % stalls
   * - ``random_clock_b``
     - a drawn clock, 25 % stalls in runs of up to 12 cycles
   * - ``random_clock_full_rate``
     - a drawn clock with ready always high, and no frame may be lost
   * - ``overflow_600``
     - a 600 MHz stream clock (beyond the specified rate), 30 % stalls in
       runs of up to 40 cycles and gaps of 0 to 4. The run must overflow,
       each mark only when full, and whole frames must follow
   * - ``stream_reset``, ``core_reset``, ``both_resets``
     - ten resets of the stream side, of the core side, or of both
       together, each in the middle of a frame
   * - ``resets_min_fast``, ``resets_min_slow``
     - resets of either side or both drawn at random, each exactly 8
       cycles of the slower clock, at 402.84 and at 156.25 MHz
   * - ``resets_overflow``
     - six resets of either side or both, of random length, at 600 MHz
       with 30 % stalls, so that resets meet overflow marks

Two stream resets in three end with a frame in the first stream cycle after
them, and the first cycle after a core reset carries a frame start when the
port is free.

What ``tb_fh_cdc`` does not check:

- That a frame starting before both sides have seen the later reset end is
  dropped. A frame whose first beat comes within 8 periods of each clock
  after a reset may arrive whole or be lost, and either passes. The
  first-cycle frame is checked only in ``tb_fh_top:resets``.
- The exact cycle at which a side stops after the other side's reset. The
  testbench allows 4 core and 3 stream periods.
- Overflow at the specified rate, which cannot happen, and the count of
  frames lost while a mark waits.

Parser
~~~~~~

``tb_fh_parse`` drives ``tba_fh_parse`` with whole frames at the core side
of the FIFO, cut marks, flushes and settings changes. A verdict responder
stands in for the symbol unit and answers each query 1 to 4 cycles after it
(a run line can change the range) with the verdict that the stimulus chose
for the frame, and not while an earlier answered frame still owes its END.
A PRB sink takes items with the ready rate of the run. The reference model
decodes each frame's bytes by the specification's tables alone and
predicts its query (stream and tag), its outcome counter, its PRB items
(RB, encoding, exponent and data) and whether its END is good.

The scoreboard checks that queries come in frame order, each item belongs
to the answered frame and equals the predicted item, the END comes after
the frame's last item with the predicted good bit, each cycle's outcome
pulses match the next frames that count, FH_SEQUENCE pulses only for a
frame out of sequence, and FH_RECEIVED follows each frame start within 32
cycles and equals the frame starts at the end. Assertions check that a
query and an item hold until taken, no PRB item lies beyond RB 99, the
unused bytes of a BFP item are zero, outputs are low in reset, and the
parser never pulses a counter of the symbol unit. At the end each frame
must be resolved and the parser idle.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - What it checks
   * - ``fields_eth``
     - each fault alone in its own frame, six of each, with the settings
       bit it needs both ways: no fault, destination MAC, VLAN ID, untagged
       and tagged frames against VLAN_CHECK, EtherType, a second tag
   * - ``fields_ecpri``
     - revision, C bit, message type, the ignored bits [3:1] set, E bit,
       subsequence, a SEQ_ID jump
   * - ``fields_len``
     - P below 12, L longer and shorter than the message, a short message
       padded to exactly 60 bytes (good), padding to any other length up to
       66 bytes, a 60-byte frame whose message is longer, a frame above
       9,216 bytes, a frame shorter than E + 4, and a frame of exactly E + 4
       bytes, which is corrupt unless the address or eCPRI check fails
       first (FH_FILTERED, FH_UNSUPPORTED)
   * - ``fields_eaxc``
     - eight of each: an unknown eAxC, an invalid entry, two entries that
       match under the mask (the lower wins), a masked compare
   * - ``fields_app``
     - dataDirection, payloadVersion, filterIndex, subframeId, slotId,
       symbolId, and the verdicts not transmitted, early, late and format
   * - ``fields_sect``
     - rb, symInc, startPrbu at or above the RB count (with numPrbu 0 half
       the time), startPrbu + count 1 to 3 above the RB count (in a last
       section, half the time also with too few PRBs, which must still be
       FH_FORMAT), numPrbu 0 taking the PRBs to the last RB, udIqWidth,
       udCompMeth, an unsupported FH_COMP without udCompHdr, a BFP exponent
       above 7, an uncompressed section, PRBs past the payload, a section
       header past the payload, 1 to 3 trailing bytes
   * - ``fields_beat``
     - TUSER, a short TKEEP in a middle beat, a last TKEEP that is not a run
   * - ``mix_s1``, ``mix_s2``
     - 300 frames, about a third good and the rest with one fault from all
       of the above, settings redrawn now and then. ``mix_s2`` gives 40 %
       of the frames a verdict other than on time and leaves half the
       cycles inside frames idle
   * - ``backpressure``, ``backpressure_slow``
     - the mix with the PRB sink ready in 30 % of the cycles and frames of
       up to 20 PRBs, or in 20 % with up to 40
   * - ``backpressure_long``
     - 300 frames of the long mix with the sink ready in 20 % of the cycles
   * - ``cut``
     - overflow and reset marks outside frames and inside them after 1 to
       all but one of their beats
   * - ``sof_inside``
     - a frame abandoned in its middle by the next frame's first beat, the
       next frame being now and then a one-beat frame of 1 to 8 bytes
   * - ``flush``
     - flushes between frames, in the first two beats of a frame, and after
       a frame's verdict
   * - ``disable``
     - ENABLE toggled between frames and cleared in the middle of a frame
   * - ``settings``
     - the settings or an eAxC entry changed in the middle of a frame,
       which keeps the settings of its first beat
   * - ``sequence``
     - SEQ_ID jumps on several streams, with eAxC entry writes and ENABLE
       toggles between frames that clear the expected numbers
   * - ``btb``
     - 60-byte BFP frames back to back with no idle cycle and a longer one
       every eighth, verdicts after 4 cycles. No frame may be stalled more
       than 4 cycles
   * - ``btb_fast``
     - the same with verdicts in one cycle
   * - ``long_s1``
     - 1,000 frames in blocks of 20 from the groups above
   * - ``rate_402``, ``rate_402_prb2`` to ``rate_402_prb4``
     - 1,000 frames of one to four BFP PRBs at the 402.84 MHz arrival rate
       in front of a 32-entry FIFO model, verdicts after 4 cycles. The model
       FIFO must never pass 32 entries
   * - ``rate_402_mix``, ``rate_402_stall``, ``rate_402_stall_prb2``
     - the same with error frames between good ones, and with verdict and
       output stalls on three frames in a row
   * - ``rate_service``, ``rate_service_prb2``, ``rate_service_mix``,
       ``rate_service_prb100``
     - every entry waiting at once. The run fails if the parser needs more
       cycles per frame than the line gives

What ``tb_fh_parse`` does not check:

- The verdicts. They come from the stimulus, so steps 10 to 12 and 14 are
  the symbol unit's and are checked in ``tb_fh_sym`` and ``tb_fh_top``.
- The PRB items of a frame after a beat with a TKEEP fault, and the items
  of a frame cut, abandoned or flushed, beyond those certain to come.
- A last beat with no TKEEP bit set.

PRB unit
~~~~~~~~

``tb_fh_prb`` connects ``tba_fh_prb`` to the real grid store with an extra
gate on the write port, and reads each slot back through the store's IFFT
port. A claim responder answers each claim 1 or 2 cycles after it shows
(never in a flush cycle or the cycle before) and grants a PRB at the run's
rate. Items come in with random idle cycles and, at the run's rate, a flush
before an item. The values of a BFP PRB must decode as m x 2^e exactly,
those of a 16-bit PRB by the store's own rounding rule, which the testbench
also checks against the package's decode function.

Claims must come in item order with the item's stream, RB and good bit.
Grid beats must belong to granted PRBs, in order, with the right slot, RB
and beat. ``o_wr_pend`` must be high from the cycle after a grant until the
PRB's last beat is taken, and low within two cycles once nothing is left.
An END claim may show only once all beats of the granted PRBs are written.
A claim and a grid beat must hold until taken, no claim may remain after a
flush, and outputs must be low in reset. Every RB of every stream is
written with known values at the start of a random run, so a refused or
flushed PRB that reaches the store shows in the read-back.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - What it checks
   * - ``exact_s1``
     - all RBs of all streams, BFP with exponents 0 to 7 and each fifth RB
       uncompressed, END items between, all granted, read back
       exactly. The run fails if an exponent was never sent
   * - ``random_s1``
     - 60 % grants, a flush before 3 % of the items, the store's port gated
       in 30 % of the cycles
   * - ``refuse_s2``
     - 20 % grants, so most PRBs are refused and must not reach the store
   * - ``flush_s3``
     - a flush before 8 % of the items. The run fails unless a flush met a
       claim or a PRB being written
   * - ``backpressure_s4``
     - the store's port gated in 60 % of the cycles, 90 % grants
   * - ``throughput``
     - 200 BFP PRBs of one stream with the store taking every beat and
       claims answered in one cycle. The PRBs may take at most 3 cycles
       each plus the store's stalls

``tb_fh_prb`` does not check the throughput with ``tba_fh_sym`` answering
the claims. The symbol unit answers two cycles after a claim shows, so the
three-cycle figure holds for this unit alone. A claim answered in the cycle
of a flush, or the cycle before, is never driven.

Symbol unit
~~~~~~~~~~~

``tb_fh_sym`` runs ``tba_fh_sym`` at its full seal lead (21,600 cycles) with
the checker ``tba_fh_sym_sva`` bound. A scheduler model hands it the
transmitted symbols of both carriers at record time from a frame bank of its
own: TDD (D S U U D D S U D D) with the DwPTS of the run's special subframe
configuration, carrier 0 at 100 RBs and carrier 1 at 50 RBs unless the run
sets another count, carrier 1 in extended CP in subframe 1 or, on request,
in every subframe. An IFFT model frees each slot at a random cycle of the
span that the Reception window section derives (the job taken by T -
START_LEAD, up to 2,048 cycles in the queue, 2,048 bins), or sends a job
zero instead. Models of the parser and the PRB unit send queries, claims and
END items for the planned frames. The output time starts 150,000 cycles
before its 32-bit wrap, and the symbols start at subframe 9 of SFN 255 by
default, so both the time and frameId wrap during a run.

The reference model follows the Binding section: each stream's bound
symbol, reference symbol and tag order, the bank in force for other tags,
pending and written masks, completion, seal, grid done and grid error. The
testbench checks in each cycle:

- each descriptor answer (ok, first RB, count) and that it comes before the
  symbol's grid deadline
- each grid done and grid error against the expected reports, within 12
  cycles of their cause and before the grid deadline, and none unexpected
- each verdict and RB count, the answer within 4 cycles of the query (or
  of the previous frame's END, if later), and no answer while an earlier
  frame still owes its END
- each claim's grant against the model (on time, bound, not sealed or
  reported, and not written or pending, which counts FH_DUPLICATE), the
  answer within 2 cycles, and each good END's commit or, if sealed,
  FH_LATE
- each counter event within 16 cycles of its cause, no pulse of a counter
  that is not the unit's, and the counts at the end
- every stream's written mask, at most 4 cycles after a change, and that
  it does not change between a grid done and the slot's free

At the end each symbol taken must have been answered and reported on all
streams of its carrier, and the unit must not be busy.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - What it checks
   * - ``on_time_both_carriers``
     - all stream symbols sent whole in one to three frames, carrier 1
       3,000 cycles after carrier 0
   * - ``partial_sealed``
     - 20 % of the stream symbols whole and 70 % in part. The seal gives
       grid done with the rest zero, and a grid error and FH_MISSING for
       the symbols with nothing sent
   * - ``no_frames_missing``
     - half the stream symbols get no frame
   * - ``early_late_wrap``
     - for each stream symbol, a frame just after its record and one
       before it (early), one after its seal and one after its slot freed
       (late)
   * - ``duplicates``
     - 60 % of the stream symbols repeat three RBs inside and across frames,
       and 60 % of the frames are sent twice
   * - ``bad_end``
     - 40 % of the frames end with an END that is not good, and nothing of
       them may be marked written
   * - ``sealcut``
     - frames of all RBs still arriving 60 to 140 cycles before the seal,
       beside partial symbols
   * - ``f1_empty_symbol_then_early``
     - half the stream symbols empty, with early and late frames around
       them, so the next symbol's frames come while the slot is still bound
       to the empty one
   * - ``f3_job_zero_slot_free``
     - job zeros in place of slot frees, and job zeros for jobs that hold no
       slot
   * - ``flush_mid_traffic``
     - a flush 1,500 cycles before the seal of a symbol a quarter into the
       run, with duplicates
   * - ``four_streams_one_seal``
     - both carriers aligned and every symbol partial, so all eight streams
       seal in one cycle and their reports queue
   * - ``extended_cp_format``
     - carrier 1 in extended CP, three stray tags per stream symbol
       (symbolId 12 and 13 of extended subframes, tags of no transmitted
       symbol)
   * - ``not_tx_disabled_carrier``
     - carrier 1 disabled in the frame bank part way through. Its later
       tags are not transmitted unless they equal an open symbol
   * - ``special_cfg0``, ``special_cfg4``, ``special_cfg9``
     - symbols from special subframe 1 with DwPTS configurations 0, 4 and 9,
       with four stray tags per stream symbol
   * - ``random_long``
     - 20 symbols per carrier with the cases above mixed
   * - ``rb_above_grid``
     - carrier 1 with an RB count of 114, above the grid's 100 RBs, and 80 %
       of the stream symbols sent whole. Such a symbol completes once all
       100 RBs are written

What ``tb_fh_sym`` does not check:

- Races. A query waits while an event of its carrier is within 8 cycles (a
  seal, a slot free or job zero, a report waiting, the next record, a
  symbol request or arrival) and for 32 cycles after a flush, and a claim
  waits while a seal of its carrier is within 4 cycles. A claim in the
  cycle before its symbol's seal, or a verdict beside a slot free, is
  therefore left to the proof.
- A query while the previous frame's claims are still coming. The parser
  model sends the next query only after the previous frame's END is taken.
- The "at once" of a grid done. The testbench allows 12 cycles, a bound of
  its own.

Bound checkers
--------------

The checkers are written from the unit's ports (for the FIFO also from its
input register, the array's write and read enables and the two run levels) and
bound by ``tba_fh_cdc_binds.sv`` and ``tba_fh_sym_binds.sv``. The unit
testbenches' file lists compile them. ``tb_fh_top`` does not.

``tba_fh_cdc_sva`` gives each beat of the stream side its frame number and
place, starts a new epoch at each hold of the write pointer, and keeps
each written entry until the core side reads it or drops its epoch. It
asserts:

- ``a_write_room``: no entry is written over an unread one
- ``a_read_filled``: no entry is read before it was written
- ``a_entry_order``: each read takes the oldest entry left, unchanged
- ``a_out_entry``: each delivered beat, other than a reset mark, is the
  entry read
- ``a_cut_empty``: a cut mark carries no frame start, last flag, TKEEP or
  data
- ``a_reset_mark_open``: a reset mark only inside a frame
- ``a_first_beat``: a frame start only outside a frame and on beat 0
- ``a_next_beat``: every other beat is the next of the same frame
- ``a_out_reset``: the output is low in reset

``tba_fh_sym_sva`` keeps the symbols as the ports show them (open from the
request to the last report or zero notice of the carrier's streams, over
for a stream from its report or zero notice), the bound symbol of each
stream, the open frame with its granted RBs, and the commit of each good
END. It asserts:

- ``a_grant_bound``: a PRB is granted only to an on-time frame whose tag is
  that of the symbol bound to its stream
- ``a_grant_unsealed``: and only before that symbol's seal
- ``a_written_good``: a written bit rises only in the cycle after a good
  END, for an RB granted to that frame, taken while its symbol was still
  bound and not sealed

Proofs
------

``make formal`` runs the default tasks of each proof from ``formal/``, and
passes only when SymbiYosys reports PASS for each task it ran. Both proofs
are bounded.

Stream FIFO proof
~~~~~~~~~~~~~~~~~

``formal/fh_cdc.sby`` proves ``tba_fh_cdc`` at four entries (a parameter, 32 in
the product) with the real synchronizer and two-clock array wrappers, through
the harness ``formal/tba_fh_cdc_fv.sv``. Each clock is the global clock gated
by a free enable, so the two clocks tick in any order and a unit edge always
falls on a global edge. With ``FV_CORE_FASTER``, which every task but ``free``
sets, there is a core edge between any two stream edges, as the core clock is
the faster one in the product. Both resets are free. The first reset may end
after one edge of each clock, since any longer first reset leaves the same
state, and every later one lasts 8 edges of each clock or more. A stream reset
ends the frame in progress, as it resets the MAC. Each beat carries its frame
number, its place in the frame, TLAST, TUSER and TKEEP in its low 26 data bits.

The properties, checked from the end of the first resets on:

- ``p_write_room`` and ``p_read_filled``: no entry is written over an
  unread one, and none is read before it was written, once both sides have
  held and run again
- ``p_entry_order``: an entry chosen freely (``i_pick``) reaches the output
  unchanged and in write order, unless a hold drops it first
- ``p_cut_empty``, ``p_reset_mark_open``, ``p_first_beat``, ``p_next_beat``
  and ``p_beat_fields``: delivered items form whole frames, with a frame
  left unfinished closed by a cut mark and a reset mark only inside a frame
- ``p_out_stable`` and ``p_out_reset``: the output holds while stalled and
  is low in reset
- ``p_run_in_time`` (with ``FV_CORE_FASTER`` only): both sides run once 8
  cycles of each clock have passed after the later reset ended
- ``p_track_ahead``, a helper on the tracked entry's ticket

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 52

   * - Task
     - Engine, depth
     - Default
     - What it reaches
   * - ``bmc``
     - ``smtbmc yices``, 30
     - yes
     - every property to step 30. A full FIFO is first reached at step 23
       and the first delivered entry at step 27, so the run checks the
       first frames of a bring-up, not a later reset.
   * - ``cover``
     - ``smtbmc yices``, 32
     - yes
     - ``c_full`` and ``c_entry``
   * - ``cover_deep``
     - ``smtbmc yices``, 52
     - no
     - ``c_overflow_cut`` and ``c_reset_cut`` (an overflow mark and a reset
       mark each closing a frame) and ``c_after_reset`` (an entry delivered
       after a later stream reset)
   * - ``pdr``
     - ``abc pdr``
     - no
     - the properties of ``bmc``, unbounded. It did not close within 40
       minutes, nor find a counterexample.
   * - ``free``
     - ``abc pdr``
     - no
     - both clocks free, without ``p_run_in_time``, which needs the clock
       ratio. It did not close within 20 minutes, nor find a
       counterexample.

What the FIFO proof does not cover:

- Anything past step 30. Delivered overflow and reset marks and entries
  after a later stream reset are reached only by ``cover_deep`` (depth
  52), which checks no property. Neither unbounded task (``pdr``,
  ``free``) closed.
- The product depth of 32 entries.
- Metastability. A synchronizer flop takes its input at the edge like any
  register, and the crossing's timing rests on the constraints of the
  Timing section.
- A first reset longer than one edge of each clock, which leaves the same
  state.

Symbol unit proof
~~~~~~~~~~~~~~~~~

``formal/fh_sym.sby`` proves ``tba_fh_sym`` with its symbol table and
verdict stage through the harness ``formal/tba_fh_sym_fv.sv``. The unit is
full size (eight streams, 100 RBs, four symbols per carrier, a 32-bit
output time), because these sizes come from the package. The seal lead is
4 cycles instead of 21,600, and requests come 1 to 12 cycles before their
seal, so seals fall early in the run. The reset is applied in the first
cycle only.

The neighbours are held to their contracts. The output time counts up by
one. The scheduler requests the next position of a carrier, holds a
request until it is taken, and asks for symbols in start order with tags
that differ from its open ones. The grid store frees only a slot that holds
a grid. The parser holds a query until its answer and drops it only with a
flush. The PRB unit holds a claim until it is answered, sends claims only
for the open frame, PRB claims only for an on-time frame below its RB
count, and its END only with no PRB write pending. The other inputs,
the frame bank included, are free.

The harness keeps the symbols and their binding as the ports show them, as
the checker does, and a symbol is over for a stream from its grid done,
grid error or zero notice. The properties:

- ``p_grant_bound``: a PRB is granted only to an on-time frame whose tag is
  that of the symbol bound to its stream
- ``p_grant_unsealed``: and only before that symbol's seal
- ``p_written_good``: the written bit of one RB, chosen freely and fixed
  for the run, rises only in the cycle after a good END of the frame that
  was granted it, taken while its symbol was bound and not sealed
- the unit's own properties, which run with them: ``p_no_grant_after_seal``
  (a grant only within the unit's own grant condition, which excludes a
  sealed or finished symbol), ``p_written_from_commit`` (a written bit
  rises only at a commit of its stream) and ``p_mask_stable`` (a mask held
  for the IFFT changes only at a free or a flush)

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 52

   * - Task
     - Engine, depth
     - Default
     - What it reaches
   * - ``bmc``
     - ``smtbmc bitwuzla``, 14
     - yes
     - every property to step 14. A grid error is first reached at step 6,
       a grant at step 9 and a commit at step 13, so the first grants and
       commits, with the seals, zero notices and slot frees around them,
       are checked.
   * - ``cover``
     - ``smtbmc bitwuzla``, 14
     - no
     - a grid error (step 6), a grant and a grant in the cycle before its
       seal (step 9), a grid done (step 11) and a commit (step 13), all
       reached on the landing's RTL; it is left out of ``make formal`` to
       keep CI short

What the proof does not cover:

- Anything past step 14, which holds the first grants and commits only.
- The verdict classes other than on time (early, late, not transmitted,
  format), the counters, the descriptor answers and the grid reports
  themselves. These are checked in ``tb_fh_sym`` and ``tb_fh_top``.
- The real seal lead and symbol spacing, and a reset after the first.

Mutants
-------

Rows M48 to M60 of ``dv/mutants/mutants.tsv`` are the fronthaul ingress's
share of the drawn one-line faults. The first twelve were drawn across the
five units, six in control lines and six in the datapath, and none fell in
``tba_fh_prb`` or ``tba_fh_regs``. M52 left the table when its line, the
symbol unit's deferred completion, was removed, and M60 was drawn in its
place. ``make mutants`` runs each row's named test with the rest, and
``dv/mutants/README.rst`` records each row's outcome.

.. list-table::
   :header-rows: 1
   :widths: 8 12 46 34

   * - Row
     - Unit
     - Fault
     - Test
   * - M48
     - symbol
     - ``||`` to ``&&`` in the verdict stage's test of a bound or candidate
       symbol for the stream
     - ``tb_fh_sym:random_long``
   * - M49
     - symbol
     - the inner loop of the completion test runs one RB further
     - ``tb_fh_sym:rb_above_grid``
   * - M50
     - symbol
     - the carrier loop of the symbol table's stores runs once past the
       last carrier
     - ``equiv:tba_fh_sym_tab``
   * - M51
     - parser
     - the frame end's pending flag after a one-beat frame that cut an open
       frame taken from the flush instead of its inverse
     - ``tb_fh_parse:sof_inside``
   * - M53
     - FIFO
     - the cut mark stays pending after it is loaded
     - ``tb_fh_cdc:stream_reset``
   * - M54
     - parser
     - the byte loop of the section header window runs once past its end
     - ``equiv:tba_fh_parse_walk``
   * - M55
     - parser
     - ``<`` to ``<=`` in the short frame rule, so a frame of exactly
       E + 4 bytes counts as corrupt instead of filtered or unsupported
     - ``tb_fh_parse:fields_len``
   * - M56
     - parser
     - an overflow mark does not raise the frame end's pending flag
     - ``tb_fh_parse:cut``
   * - M57
     - parser
     - the section walk's emit strobe defaults to high
     - ``tb_fh_parse:mix_s1``
   * - M58
     - parser
     - the eCPRI revision check inverted
     - ``tb_fh_parse:fields_ecpri``
   * - M59
     - parser
     - a flush leaves the parser waiting for a verdict
     - ``tb_fh_parse:flush``
   * - M60
     - symbol
     - the reset value of the verdict stage's second-stage valid is 1
     - ``tb_fh_sym:random_long``

M50 and M54 only add writes to an index outside their array, so their rows
name an equivalence proof of the module with and without the fault in
place of a run. M49 only changes the result for an RB count above the
grid's 100 RBs, which ``tb_fh_sym:rb_above_grid`` sets.
