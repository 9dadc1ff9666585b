DMA
---

``tba_dma`` splits into one ring engine per carrier, a grid fetch engine
shared by the eight streams, a status writer, and a top level that owns the
AXI read channels, the event counters and the result port.

======================  ================================================================
Module                  Role
======================  ================================================================
``tba_dma``             AR arbitration and read slot count, R register and demux,
                        descriptor read FIFO, result arbiter, event counters,
                        flush drain flag and ring restart hold
``tba_dma_ring``        one carrier: ring pointers and state, two-entry descriptor
                        buffer, matching, per-antenna job state, status request,
                        head retirement
``tba_dma_symq``        one carrier's open symbols with deadline capture
``tba_dma_grid``        job pick in deadline order, burst issuer, burst FIFO,
                        beat path and output FIFO to ``tba_grid``, slot ownership
``tba_dma_wr``          AW and W registers, two writes in flight, B tracking
``tba_dma_pkg``         tag, descriptor and antenna-state types, helpers
======================  ================================================================

Ring engine
~~~~~~~~~~~

Ring positions are counted modulo 2048 beside the 10-bit indices, so "before
the captured tail" is the sign of an 11-bit difference and never needs the
ring size. A doorbell adds (new tail - old tail) mod RING_SIZE to the tail
count, which is one 11-bit subtract and a conditional add of the size.

The symbol queue keeps four symbols per carrier with their deadline
(T - GRID_LEAD - DESC_LEAD, one 32-bit subtract on entry). Each entry compares
a registered copy of ``i_out_time`` with its deadline every cycle. Because
the tail count is also one cycle behind the doorbell, the capture in cycle
n + 1 uses the tail after the doorbells of cycle n, which is the rule at the
port.

The descriptor buffer is a two-entry FIFO in ring order. An entry walks
through free, requested, reading, held, matched, status, writing and retired.
The matching step looks at the oldest open symbol and the oldest unconsumed
entry, applies the ordered rules of the interface, and writes its result into
a one-entry output register; a step that gives a result waits until that
register is free. A matched entry keeps an antenna state (waiting, running,
ended), a delivered bit and a reason per antenna. When all four have ended,
the entry computes its status and asks for a write. The oldest entry leaves
the FIFO when its write response has come back, and only then does the head
move, so the reuse rule holds by construction.

An abort turns held entries and matched entries into aborted ones, marks
reading entries to drop their data without a status, cancels a request not
yet issued, and tells the grid engine to drop the carrier's running jobs.

Grid fetch engine
~~~~~~~~~~~~~~~~~

The pick runs in three registered stages: per carrier the oldest matched
entry with a waiting antenna whose slot is free (lowest antenna first), then
the earlier of the two carriers' T (ties to the lower stream), then a start
that checks the choice against the current slot and antenna state, a zero in
the same cycle, and a ring stop. One job issues at a time. Grid data returns
in order on one ID, so issuing a job's bursts back to back costs nothing
against interleaving and keeps deadline order.

The issuer computes each burst length in the cycle after the previous burst,
as the least of 64, the beats left and the beats to the next 4 KiB boundary.
The burst FIFO (eight entries) carries stream, job generation, first-burst
flag, first RB and last-burst flag. The beat path rebuilds RB and beat index
from a running counter that the first burst of a job loads.

Per stream the engine keeps ownership, active, drop, error and release flags,
a one-bit generation that toggles at each job start, and the bursts in flight.
A beat is dropped when its burst's generation is no longer current, the job
is dropping, or its response is an error. A dropping job ends when its last
burst has returned; a delivered job ends when the grid store takes its last
beat. A release frees the slot once nothing of the stream is in flight.

The output FIFO toward ``tba_grid`` has four entries. Room for RREADY is
registered: a beat may be taken when the FIFO can hold every beat already
accepted plus one, so the path runs at one beat per cycle when the grid store
does not stall.

Read channel
~~~~~~~~~~~~

One AR register serves descriptors (first) and grids. Two counters limit the
reads in flight to eight and the grid reads to seven. R beats are registered
once and then split by ID: descriptor beats go to the ring named by a small
FIFO of descriptor reads, grid beats to the grid engine. RREADY is the OR of
a registered grid-room flag and a decode of RID. This one input-to-output
path is intended: it lets a descriptor beat pass a stalled grid beat as the
interface requires, and it is one 2-bit compare and two gates.

Status writer and events
~~~~~~~~~~~~~~~~~~~~~~~~

The writer takes one request at a time from the two rings (alternating), holds
AW and W valid until each handshake, and keeps the carrier and entry of up to
two writes in flight to route the responses. BREADY is high after reset.

Events come from the two rings, the grid engine and the writer. Each event
kind has a small counter that adds the sources of a cycle and emits one event
per cycle, so no event is lost when two sources fire together.

Storage
~~~~~~~

All state is in flops, about 3,600 by count of the declared registers (two
rings of about 1,100 each for the descriptor buffer and symbol queue, about
950 in the grid engine, of which 568 are the output FIFO, and about 400 in
the top level and writer). This is an estimate from the RTL, not a
synthesis report.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/dma``) drives the DMA with its own AXI4 slave
and memory model, a software model of both rings, and stand-ins for the
scheduler (symbols, job zeros, an IFFT server that reads one slot at a time in
deadline order and pulses the slot free) and the grid store. The slave gives
each burst a random latency of up to 983 cycles, stalls every channel at
random, returns data in order per ID and may interleave IDs, injects read and
write errors, and drops its queues on reset. It checks the AXI rules of the
interface (burst shape, 4 KiB, eight reads in flight, seven grid reads, status
write shape, two writes in flight, no descriptor beat stalled).

Expected results come from a reference model of the matching rules written
from the interface notes: for each symbol its result and descriptor, for each
descriptor its status code and antenna bits, and the event counts. Grid data
is compared with DDR at done and again at the IFFT start. Software scribbles
over every descriptor and its grid buffers the moment the head passes them,
and the DDR model reads memory at the time it sends each beat, so a read after
the head has moved shows up as a data error.

=============  ===================================================================
Test           What it covers
=============  ===================================================================
basic          both carriers, early descriptors, RB counts 6 to 100
random         late, invalid, malformed, between-symbol and missing descriptors,
               rings of 8 and 5 entries, heavy stalls
errors         read errors on grid and descriptor bursts, write errors; no
               grid may be late, so an errored job must free its slot alone
deadline       descriptors made visible exactly at the deadline (served) and
               one cycle later (late and missing); carrier 1's descriptor read
               goes out while seven grid reads of carrier 0 are in flight
reuse          rings of 2 and 3 entries, 1 to 4 RBs, buffers reused at once
abort          abort with three grid bursts in flight, drain, restart; abort
               with an open symbol (ok = 0, no event); abort with a descriptor
               read in flight and an enable edge while aborting
abort_nozero   the abort test with the scheduler stand-in's zeros withheld for
               every grid not yet delivered: a stopped ring must free those
               slots by itself, no grid late (a delivered grid keeps its slot
               until the IFFT read or a zero, so it still gets its zero)
flush          relock flush with a fetched, unmatched descriptor (status
               aborted), rings idle, fresh start with new tags
flush_early    enable edge and new descriptors right after the flush: no ring
               runs while ``o_busy`` is high, the drain ends, the rings start
               in the cycle after it and serve the new symbols
gridlate       DESC_LEAD of 4,000 at full load: late grids with bursts in
               flight, slots released after the drain, next grids correct
reset          reset with reads in flight, doorbell and symbol right after it;
               AXI valid and ready low from the first reset cycle
full           8 streams of 100 RBs, a symbol every 35,072 cycles per carrier,
               both carriers aligned, random latency up to 983, DESC_LEAD 8,704,
               descriptors visible exactly at the deadline
full_max       the same with every latency at 983 cycles
=============  ===================================================================

Every test passes in both simulators on the seeds of ``tb_dma.tests``.
The testbench waits for quiet on the unit's internal activity flag, since
``o_busy`` only covers a flush drain. At full load with every latency at 983 cycles, the last
grid of a symbol is delivered 78 to 126 cycles before its grid deadline
(``full_max`` in the two simulators), and no grid is late.
