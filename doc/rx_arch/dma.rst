Bin packer and write master
---------------------------

``tba_rxpack`` takes the finished jobs of the FFT unit in order, reads each
job's wanted bins from the pool one per cycle, frees the job's pages and turns
the bins into the bytes of one antenna block. It first hands ``tba_rxdma`` a
block record (``rx_blk_t``) and then the block's 16-byte beats. ``tba_rxdma``
gathers the four blocks of a slot. At the slot's first block it makes the
checks of the ring, then writes every block that is not lost with INCR bursts
at the slot's place in DDR, writes the 64-byte header once every data burst of
the slot has its response, and advances PROD on the header's OKAY.

======================  ================================================================
Module                  Role
======================  ================================================================
``tba_rxpack``          job intake, read sequencer, page frees, write FIFO credits,
                        block record
``tba_rxpack_comp``     fit masks, RB gather, exponent, rounding add, shift and
                        saturation, byte packing
``tba_rxpack_fifo``     beat FIFO in two ``tba_ram_2p`` banks with a droppable tail,
                        the packer's write FIFO and the write master's write buffer
``tba_rxdma``           AXI port, events, interface assertions
``tba_rxdma_in``        block intake, slot start, block addresses, bursts
``tba_rxdma_ring``      one per ring: run state, PROD, sequence number, size limits,
                        slot in progress
``tba_rxdma_axi``       burst queue, address issue, W sequence, responses in issue order
``tba_rxdma_pkg``       slot tag, status and header types, header beat layout
``tba_grid_pkg``        the compression rule, shared with ``tba_grid_comp``
======================  ================================================================

Block port
~~~~~~~~~~

The compression of a block is only known once its last RB is through, while
the write master needs the packer's saturation for the header alone, which is
written last. The flag therefore travels with the block's last beat on one
wire beside the beat data, so the packer never holds a block back.

=================  ====  =====  =========================================================
Port               Dir   Width  Meaning
=================  ====  =====  =========================================================
``o_blk_valid``    out   1      block record offered
``o_blk``          out          ``rx_blk_t``: the job as it came and the beats that follow
``i_blk_ready``    in    1      record taken
``o_beat_valid``   out   1      beat offered, after its block's record was taken
``o_beat_data``    out   128    block bytes, little endian, zero past the data
``o_beat_sat``     out   1      with the block's last beat: an RB of the block saturated
``i_beat_ready``   in    1      beat taken
=================  ====  =====  =========================================================

A lost job gives a record with zero beats and no flag. The write master
takes a record only after the last beat of the previous block.

Packer
~~~~~~

A job is taken when the previous one has issued its last read and its record
has been taken. The record is loaded at the take with the beat count: 3N
uncompressed, (7N + 3) / 4 compressed, 210 or 35 for a PRACH job, 0 for a
lost one.

The FFT unit leaves the bins that the packer sends at positions 0 upwards of
the job's first pages, in sending order (see the forward FFT), and gives the
job's other pages back itself. The packer therefore reads positions 0 to
12N - 1 of a symbol job and 0 to 838 (format 4: 138) of a PRACH job with one
11-bit position counter that starts at 0 and never wraps. Page list entry
pos[10:8] and word pos[7:0] address the pool, so a job reads
(12N + 255) / 256 pages (839 bins take four, 139 take one). The last-bin and
compressed flags of each read ride in a shift register of POOL_RD_LAT stages
to meet the data, and an assertion checks that the shift register and
``i_rd_valid`` agree.

Pages are read in order, so a page is freed after its last word: the read of
word 255 or the job's last read registers the free, and ``o_free_valid``
names the page in the same cycle as that read's request on the pool port.
Two frees are at least four cycles apart (43 RBs end four bins into their
third page), and the packer never frees a page that the FFT unit has
returned. Assertions check that each page
of a job is freed once, that a read names one of the job's packed pages, and
that every packed page of a job is freed before the next job is taken.

The pool read port has no back-pressure, so a read is issued only when the
write FIFO (32 beats) is sure to have room for every beat it completes. A
credit counter starts at the FIFO depth. An uncompressed read takes one credit
every fourth bin. A compressed job takes, at the first bin of RB r, the beats
that RB completes: 1, 2, 2 and 2 for r modulo 4 equal to 0 to 3, and one more
at the last RB when N modulo 4 is not zero, for the padded beat. Every beat
that leaves returns one. The credits of a job add up to its beat count.

The data path takes one bin per cycle and works on records of up to 12 bins,
one RB or the tail of a PRACH job:

==================  =================================================================
Stage               Work
==================  =================================================================
input               registered pool data with its tags
fit mask            ``fit_mask`` of I and Q, ANDed: the exponents that hold the bin
gather              12 words and the AND of their masks
hold                the record, zero above a short tail
exponent            ``pick_exp``. An RB whose mask has bit 7 clear saturates.
rounding add        24 17-bit adds of 2^(e-1), of 0 when uncompressed
shift, saturate     ``mant_of`` into the exponent byte and 24 nine-bit mantissas
                    (28 bytes), or the 12 words as read (48 bytes)
byte packing        16-word window toward the write FIFO
==================  =================================================================

Records are at least seven bins apart (the shortest is the 7-bin tail of a
format 4 job), so the exponent and rounding stages can read the hold register
directly. The window keeps the bytes not yet sent as 32-bit words. A record is
placed behind fewer than four waiting words, so it lands at one of four
offsets. Full beats leave from the bottom, and the job's last beat leaves with
the zeros above its data and with the OR of the job's RB saturations.
``o_evt.sat_pack`` pulses once per saturated RB.

The rule (``fits``, ``fit_mask``, ``beat_fit_mask``, ``pick_exp``,
``round_bias`` and ``mant_of``) lives in ``tba_grid_pkg``, and the downlink
compressor calls the same functions.

Write master
~~~~~~~~~~~~

The intake takes one block record at a time. It works out the ring
(r = 2 kind + c), the antenna and the data size D (28 N, 48 N, 3,356 or 556
bytes) and its padded size Dp. A later block goes to the slot its ring has
open, or is dropped with its beats when its slot was refused. The first
block of a slot waits until its ring has no slot in progress, then asks the
ring, which answers in the same cycle:

1. not RUNNING: refused, no event
2. full, (PROD + 1) modulo SLOTS equal to ``i_ring_cons`` in that cycle:
   refused, ``ring_full``
3. Dp > BLOCK_STRIDE or Dp > SLOT_STRIDE - 64 - 3 BLOCK_STRIDE: refused,
   ``slot_size``
4. otherwise the slot opens at PROD

The ring computes the second limit in two stages from its settings. Its run
level is delayed by the same two cycles, so a ring never starts on stale
limits. The other three blocks of a refused slot are dropped without events.

We keep one slot in progress per ring. The first block of the next slot of a
ring waits, and holds the block port, until the previous slot of that ring has
its header response, at most about two write latencies after its last block.
It can only happen at the first of four blocks, mostly when a ring's slots
follow each other with no block of the other carrier between them. The wait
spares each ring a second slot context and the ordering of two headers in one
ring. A block of 100 RBs takes about 1,200 cycles to pack, so even with the
wait the packer keeps up with the FFT's 2,048 cycles per job.

Block addresses come from a five-cycle pipeline that runs every cycle on the
held record: the ring's PROD, stride and base are registered, two partial
products of PROD with SLOT_STRIDE / 64 are formed and recombined, BASE is
added, and then 64 + a BLOCK_STRIDE. The slot address goes to the ring with
the first block, lost or not, since the header needs it.

Data goes through a 64-beat write buffer, store and forward. A burst is the
least of 64 beats, the beats left in the block and the beats to the next
4 KiB boundary. Its beats enter the buffer as they arrive, and once the last
one is in, the burst is committed and queued (four entries) for its address.
A W burst therefore never waits for the packer, and a flush can drop a
partial burst whose address was never sent. The length of the next burst is
computed in the cycle after a burst ends, which costs one cycle per burst.

The AXI engine loads one AW register, headers first, and counts a burst in
flight from the load to its response, at most eight. Each load also pushes
the burst's kind and length into the W sequence and its ring, antenna and kind
into the tag FIFO. W beats come from the write buffer or, for a header, from
the ring's fields, and may be presented before the address handshake.
Responses arrive in issue order on one ID, so the tag FIFO head routes each
one to its ring in the cycle it arrives. ``o_axi_bready`` is ``i_rst_n``.

Ring and slot states
~~~~~~~~~~~~~~~~~~~~

=============  =================================================================
State          Left when
=============  =================================================================
STOPPED        run high: RUNNING
RUNNING        run low: STOPPING
STOPPING       no slot in progress: STOPPED
ERROR          run rises: RUNNING
any            header error response: ERROR
=============  =================================================================

ERROR is left on a rising edge of ``i_ring_run`` only, so a run bit that stays
set across the error does not restart the ring. The register file is
expected to clear its run bit when it reads ERROR. A clear pulse in STOPPED or
ERROR sets PROD and the error slot to zero. The sequence number counts every
published slot since reset.

=============  =================================================================
Slot phase     Meaning
=============  =================================================================
IDLE           no slot in progress
FILL           blocks arriving; data bursts counted at commit
WAIT           antenna 3 done; the header is asked for when no data burst is
               pending
HDR            header issued
DRAIN          abandoned by a flush; waits for its data responses
=============  =================================================================

A data error response sets the bus-error status of its antenna. The header's
OKAY advances PROD and the sequence number at the same edge, so both show in
the next cycle together with ``sf_done`` (a symbol slot with ``last_of_sf``)
or ``prach_slot``. A header error sets ERROR and RXR_ERR_SLOT and pulses
``ring_err``. Every error response pulses ``bus_err``.

Flush and reset
~~~~~~~~~~~~~~~

While ``i_flush`` is high the intake drops every record and beat it is offered,
a block cut by the flush loses its uncommitted burst, and every slot in FILL
turns to DRAIN and never writes its header. A slot whose four blocks were all
in before the flush completes and publishes, since its data is complete.
Committed bursts are still written and answered. ``o_busy`` stays high while
a block, a slot, a buffered beat or a burst is outstanding, so the flush ends
with nothing in flight. After a flush each ring expects a first block again,
and a later block without an open slot is dropped.

``i_flush`` must stay high until ``o_busy`` is low. The block's flush does
so, since it lasts at least 1,024 cycles and ends only when every unit is
idle. A one-cycle flush in the cycle after a slot's first block is taken
leaves ``o_busy`` high with nothing in flight (seen in a probe of
``tb_rxdma``). The assertion ``a_flush_held`` checks the rule in every
simulation.

Reset clears every control register. Every ready and valid output is gated
with ``i_rst_n``, so none is high in a reset cycle. The packer's job input
and the write master's block input leave reset ready, so a transfer in the
first cycle after reset is taken.

Storage and timing
~~~~~~~~~~~~~~~~~~

Everything is in flops. Unit synthesis at the slow corner gives 7,054 registers in
the packer, of which 4,128 are the write FIFO, and 10,720 in the write master,
of which 8,192 are the write buffer. Both meet the 2,034 ps clock by the
synthesis estimate, with 4 ps and 11 ps to spare, which the tool spends on
area: its guess for a build for speed leaves about 550 ps.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/rxdma``) runs the packer and the write master
together. A pool model returns data POOL_RD_LAT cycles after each read and
checks every read address against the bin map, and every free against the
job's pages and its last read. A job source offers symbol and PRACH jobs
antenna by antenna, both carriers interleaved, with lost and saturated
antennas, and a direct source can drive the write master alone. The AXI4
slave gives each burst a latency up to 983 cycles, stalls AW and W at random,
injects SLVERR and DECERR, and drops its queues on reset.

Expected results come from a reference written from the interface notes: the
block bytes (its own compression, independent of the package functions),
every slot decision, the slot address, header, statuses and sequence numbers,
PROD, the slot events in the exact cycle, and the event counts. Every packer
beat is checked, every DDR write is checked against the slot that owns its
address at the time it is written, and every published slot must have all its
expected beats written during its lifetime. Software changes (CONS, run, clear,
strides, flush) happen only at points where no slot start can be pending, so
the reference and the design see the same state.

=================  ===============================================================
Test               What it covers
=================  ===============================================================
basic              both carriers and PRACH, RB counts 6 to 100, both modes
random             heavy stalls, long latencies, data errors, random RB counts,
                   then short blocks against slow responses with eight bursts
                   in flight
full               ring of 3 slots without consumer, slow consumer, recovery
size               strides exactly large enough and 64 bytes short, RB count
                   and mode changes in service
errors             data errors, header errors on both rings, ERROR with PROD
                   kept, clear and restart at slot 0
stop               stop during a slot: STOPPING, the slot publishes, STOPPED
flush              flush inside a block, in the cycle of a burst's last beat, and
                   right after a slot's last block while its header is pending
flush_start        flush 1 to 16 cycles after the first block of a slot is taken,
                   held until idle: no burst or header of the slot, its other
                   blocks dropped, the next slot at the same PROD
reset              reset with bursts in flight, a job into the packer and a
                   block into the write master in the first cycle after reset
wrap               1,100 slots in a ring of 1,024, PROD wrap
=================  ===============================================================
