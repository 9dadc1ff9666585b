DMA (tba_dma)
-------------

``tba_dma`` is an AXI4 master with one descriptor ring per carrier. For every
transmitted symbol that ``tba_sched`` hands it, the unit finds the matching
descriptor in the carrier's ring, reports the outcome, fetches the four grids
of the symbol into the grid store, and writes a status word back into the
descriptor. Software fills descriptors and grids in DDR and rings a doorbell
(the tail index); the hardware reports progress through the head index.

Ports
~~~~~

=============================  ====  =======  ============================================================
Port                           Dir   Width    Meaning
=============================  ====  =======  ============================================================
``i_out_time``                 in    32       output time, compared modulo 2^32
``o_axi_ar*``, ``i_axi_r*``    both  --       AXI4 read channels, 128-bit data, 40-bit address
``o_axi_aw*``, ``i_axi_b*``    both  --       AXI4 write channels (with ``o_axi_w*``), status writes only
``i_ring_cfg``                 in    2 x 51   ``ring_cfg_t`` per carrier: base and size
``i_ring_en``                  in    2        enable level per ring
``i_ring_abort``               in    2        abort pulse per ring
``i_ring_tail``                in    2 x 10   tail index per ring
``i_ring_tail_wr``             in    2        doorbell pulse, the new tail is on ``i_ring_tail``
``o_ring_head``                out   2 x 10   head index per ring
``o_ring_state``               out   2 x 2    ``ring_state_e`` per ring
``o_ring_stop``                out   2        a running ring stops by an abort or a low enable (never by a flush)
``i_desc_lead``                in    17       DESC_LEAD in cycles
``i_flush``                    in    1        relock flush pulse
``o_busy``                     out   1        a flush is draining
``i_sym_valid``                in    1        ``dma_sym_t`` offered
``i_sym``                      in    --       symbol: carrier, seq, tag, CP type, RB count, start T
``o_sym_ready``                out   1        symbol accepted when high together with valid
``o_desc_res_valid``           out   1        one-cycle result pulse
``o_desc_res``                 out   --       ``desc_res_t``: carrier, seq, ok, first RB, RB count
``o_grid_done_valid``          out   1        the job's last grid beat was taken by the grid store
``o_grid_done``                out   5        ``job_id_t``
``o_grid_err_valid``           out   1        a read error ended the job's grid fetch
``o_grid_err``                 out   5        ``job_id_t``
``i_job_zero_valid``           in    1        ``job_zero_t`` offered (always taken)
``i_job_zero``                 in    7        job id and ``zero_reason_e``
``o_grid_wvalid``              out   1        grid beat offered
``o_grid_wbeat``               out   --       ``grid_beat_t``: slot, RB, beat 0 to 2, 128-bit data
``i_grid_wready``              in    1        grid store takes the beat
``i_slot_free``                in    8        the grid store has finished reading that slot
``o_evt``                      out   13       ``evt_t``: late_desc, invalid_desc, missing_desc, bus_err
=============================  ====  =======  ============================================================

Descriptor ring
~~~~~~~~~~~~~~~

A ring has RING_SIZE entries (2 to 1024) of 64 bytes at RING_BASE + 64 i.
RING_BASE must be 64-byte aligned. Software writes descriptors at the tail,
then writes the new tail index (doorbell). The ring is empty when head equals
tail, and software keeps one entry free, so at most RING_SIZE - 1 descriptors
are posted. ``o_ring_head`` is the index of the oldest descriptor the hardware
has not retired.

All fields are little endian.

============  =========  ============================================================
Bytes         Bits       Field
============  =========  ============================================================
0 to 3        [3:0]      symbol index in the subframe
              [7:4]      subframe, 0 to 9
              [17:8]     SFN
              [24]       CP type, 1 for extended
4 to 7        [6:0]      first RB
              [22:16]    RB count
8 to 15                  reserved, ignored
16 + 8a       [39:0]     grid address of antenna a (a = 0 to 3), bits [3:0] ignored
to 23 + 8a
48 to 51                 status, written by the hardware (below)
52 to 63                 reserved, ignored
============  =========  ============================================================

Status word (bytes 48 to 51):

=========  ======================================================================
Bits       Meaning
=========  ======================================================================
[7:0]      ``desc_status_e``: 1 done, 2 late, 3 invalid, 4 grid late, 5 bus error,
           6 aborted
[11:8]     antennas whose grid was not delivered to the grid store
[30:12]    0
[31]       1, the word has been written
=========  ======================================================================

The grid of one antenna holds RBs first_rb to first_rb + rb_cnt - 1 back to
back, 48 bytes per RB. RE j of the RB (j = 0 to 11, subcarrier 12 rb + j) is a
32-bit little-endian word at byte 4 j, I in bits [15:0] and Q in [31:16], both
s2.13. One RB is three 16-byte beats; RE j sits in beat j / 4 at bits
[32 (j mod 4) + 31 : 32 (j mod 4)].

Ring states and control
~~~~~~~~~~~~~~~~~~~~~~~

- A ring leaves RING_IDLE for RING_RUNNING on a rising edge of
  ``i_ring_en`` (0 in one cycle, 1 in the next), except during a flush drain
  (see below). It starts reading at the
  current head, with the tail taken from ``i_ring_tail``. An enable that is
  already high does not restart a ring that went idle; software clears and
  sets it. A rising edge seen while the ring is aborting is kept and restarts
  the ring once it is idle, if the enable is still high.
- ``i_ring_abort``, ``i_flush`` or a low ``i_ring_en`` stop a running ring: it
  enters RING_ABORTING in the next cycle and RING_IDLE once everything below
  has drained. A running ring always passes through RING_ABORTING. An abort
  pulse on an idle or aborting ring stops nothing.
- RING_BASE and RING_SIZE must not change while the ring is running or
  aborting, and the head must be below a new RING_SIZE. Head and tail reset to
  0 with ``i_rst_n``.

Symbols and results
~~~~~~~~~~~~~~~~~~~

``o_sym_ready`` is registered; a symbol is taken in a cycle with valid and
ready high. The unit holds up to four open symbols per carrier and lowers
ready when either carrier's queue could be full. Every accepted symbol gets
exactly one result on ``o_desc_res`` (with its carrier and seq), whatever
happens to the ring, the reset aside. Results come one per cycle at most.

The descriptor deadline of a symbol with start T is
DL = T - GRID_LEAD - DESC_LEAD, with DESC_LEAD taken from ``i_desc_lead`` when
the symbol is accepted. In the first cycle whose ``i_out_time`` is not before
DL (``time_before`` modulo 2^32), the unit captures the carrier's tail. A
doorbell pulse in that same cycle is included in the captured tail, and one
in the following cycle is not. A symbol accepted in or after the cycle of its
deadline captures the tail including every doorbell up to its acceptance
cycle.

Tags (SFN, subframe, symbol) are ordered by SFN modulo 1024 (a before b when
(b - a) mod 1024 is 1 to 511), then subframe, then symbol.

Descriptors are consumed in ring order, each carrier on its own. Let S be the
oldest open symbol, D the oldest fetched descriptor not yet consumed, and L
the tag of the last symbol that received a result (none after reset, a
restart or a flush). One of the following happens at a time:

1. S was captured while the ring was not running: S gets ok = 0, no event.
2. S is captured and no descriptor at a ring position before its captured
   tail is left unconsumed (fetched or not): S gets ok = 0 and a
   ``missing_desc`` event.
3. D had a read error: D gets status bus error (antennas 0xF). The error was
   counted as ``bus_err`` when its data arrived. No symbol is affected.
4. D's symbol index is 14 or more (12 or more with extended CP) or its
   subframe is 10 or more: status invalid, ``invalid_desc``.
5. L exists and D's tag is not after L: status late, ``late_desc``.
6. No symbol is open: wait.
7. D's tag is before S's: status invalid and ``invalid_desc`` if L exists
   (the tag lies between two symbols and names none), else status late and
   ``late_desc``.
8. D's tag equals S's: if rb_cnt is 0, first_rb + rb_cnt exceeds the carrier's
   RB count in the symbol, or the CP type differs, D gets status invalid,
   ``invalid_desc``, and S gets ok = 0. Otherwise S gets ok = 1 with D's
   first RB and RB count, and D serves the symbol's four jobs.
9. D's tag is after S's: S gets ok = 0 and a ``missing_desc`` event.

Rules 2 and 8 fit together as follows: a descriptor at or beyond the captured
tail never serves the symbol, even with the right tag. The symbol is missing
by rule 2, and the descriptor is then late by rule 5. A descriptor before the
captured tail serves the symbol even when it is fetched after the deadline.
While a ring is running, the unit prefetches up to two descriptors as soon as
the tail shows them.

When a ring stops (abort, flush, enable low), every open symbol of the
carrier gets ok = 0 without an event. Symbols accepted while a ring is idle
or aborting stay open and are served normally if the ring runs again before
their deadline (rule 1 otherwise).

Grid fetch
~~~~~~~~~~

The job of stream s = 2a + c for a symbol with seq q is ``{s, q}``, and its
grid goes to grid slot s. A job is ready to fetch when its descriptor has
matched and slot s is free. Among ready jobs the unit starts the one with the
earliest T, ties to the lower stream, and issues all of that job's bursts
before it starts the next job. Slot s is free after reset, after
``i_slot_free[s]``, and after the job holding it is released (below).

Beats go to the grid store in order as ``grid_beat_t``: slot s, RB
first_rb + k / 3 and beat k mod 3 for the job's k-th beat. ``o_grid_wvalid``
stays high until ``i_grid_wready``. When the job's last beat is taken,
``o_grid_done`` reports the job one cycle later.

A read error (RRESP not OKAY) on a job's data reports the job on
``o_grid_err``, raises ``bus_err`` once, stops its bursts and drops its
remaining beats. The job is not reported done.

``i_job_zero`` for job ``{s, q}`` acts on the job only if it holds slot s:

- If its grid is still being fetched, the remaining bursts are not issued and
  the beats still in flight are dropped. The zero reason is kept for the
  status word (grid late or start late give grid late, abort and descriptor
  give aborted).
- The slot is released once the last beat in flight for the job has
  returned, at once if none is. A job zeroed after its grid was delivered
  therefore frees its slot at once, so tba_sched must not send a zero for a
  job whose IFFT read has begun (that read frees the slot itself).
- A job that holds no slot (its fetch never started) is dropped before it
  starts. Zeros for unknown jobs are ignored.

A job stopped by a read error or by a ring stop also releases its slot once
its beats have returned. A flush releases every slot once no read is in
flight.

Head, status and reuse
~~~~~~~~~~~~~~~~~~~~~~

Each consumed descriptor gets one status write: a single 16-byte beat at
base + 64 i + 48 (AWLEN 0, AWSIZE 4, INCR, WSTRB 0x000F, AWID AXI_ID_STATUS,
AWCACHE 0011, AWPROT 0) carrying the status word in bytes 0 to 3. At most two
status writes are in flight. A descriptor that served a symbol is written
when all four of its grids have ended (delivered, dropped or never started).
Its code is aborted if any undelivered grid was stopped by an abort, else bus
error if any had a read error, else grid late if any was zeroed, else done.
Bits [11:8] mark the undelivered antennas.

The head moves past a descriptor only after all its grid reads have ended
(data returned or dropped) and the response to its status write has arrived.
A write response that is not OKAY raises ``bus_err`` and nothing else; the
descriptor retires as usual. Software may reuse a descriptor entry and the
grid buffers it names once the head has passed it.

AXI reads
~~~~~~~~~

- 128-bit data, 40-bit addresses, ARSIZE 4, ARBURST INCR, ARCACHE 0011,
  ARPROT 0.
- Descriptors are read as one 4-beat burst on AXI_ID_DESC. Grids are read on
  AXI_ID_GRID in bursts of at most 64 beats that never cross a 4 KiB boundary.
  A new burst starts at a 4 KiB boundary or after 64 beats.
- At most eight read bursts are in flight, at most seven of them grid bursts,
  so a descriptor read always finds a slot.
- Grid data must return in order. ``o_axi_rready`` is high for any beat with
  RID = AXI_ID_DESC, so descriptor data never waits behind grid data, and
  follows the room in the grid path for other beats. RREADY depends on RID in
  the same cycle.
- Descriptor and grid beats may interleave.

Abort, flush and reset
~~~~~~~~~~~~~~~~~~~~~~

When a ring stops (abort pulse, flush, or enable low while running):

- no new read is issued for the carrier;
- descriptor reads in flight finish with their data dropped; those
  descriptors get no status and stay below the tail, so they are read again
  after a restart;
- descriptors fetched and not yet consumed, and descriptors whose grids are
  still in progress, get status aborted and are written; descriptors whose
  outcome was already decided keep it;
- grid reads in flight finish with their data dropped, and each stopped job
  releases its slot when its beats have returned;
- the ring is RING_ABORTING until every read and write of the carrier has
  ended and every fetched descriptor has retired, then RING_IDLE.

A flush (``i_flush``, one cycle at a relock) stops both rings as above, with
status aborted written the same way. The rings are idle afterwards and need an
enable edge. ``tba_sched`` also sends job zeros for the carrier's pending jobs;
they do not change the outcome.

After a flush, ``o_busy`` is high until the work that was in progress has
drained: no read or write is in flight, no descriptor is fetched and not
retired, no symbol is open, no grid job is active, no slot release is pending,
no ring is aborting and no event is being counted out. It rises in the cycle
after ``i_flush`` and is low outside a flush. While it is high no ring
restarts. A rising edge of ``i_ring_en`` seen during the flush or its drain is
kept and restarts the ring in the cycle after ``o_busy`` falls, if the enable
is still high. Software may therefore enable the rings and post descriptors
before the flush has ended, and the new work does not hold the flush.

``i_rst_n`` is ARESETn. The AXI valid and ready outputs (``o_axi_arvalid``,
``o_axi_rready``, ``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_bready``) are
low in every cycle with ``i_rst_n`` low, the first one included, because they
are gated with ``i_rst_n``. The other valid and ready outputs are low from the
first clock edge with ``i_rst_n`` low until the edge after it rises. Symbols,
doorbells and zeros presented in the first cycle after reset are taken
normally once ready is high.

Events
~~~~~~

``o_evt`` sets only ``late_desc``, ``invalid_desc``, ``missing_desc`` and
``bus_err``, one bit per cycle each. Several causes in one cycle are counted
out in later cycles, so none is lost.

Minimum DESC_LEAD
~~~~~~~~~~~~~~~~~

The smallest DESC_LEAD is the time from a doorbell at the descriptor deadline
to the last grid beat of both carriers, when both carriers' symbols share the
same T and every burst sees the largest latency L = 983 cycles (2 us) from
its AR handshake to its first beat, with beats streaming at one per cycle
after that.

- Descriptor: AR three cycles after the doorbell, the last descriptor beat
  L + 3 cycles later, the first grid AR nine cycles after that, so
  L + 15 = 998 cycles.
- Grids: 8 x 300 beats. A grid of 300 beats takes at most six bursts (five of
  64 beats plus the splits at two 4 KiB boundaries), so 48 bursts share seven
  read slots. A slot turns round in L + n + 3 cycles for a burst of n beats,
  and grid data returns in order. A cycle-level evaluation of this recursion
  over the starting offsets of the eight grids gives at most 7,625 cycles from
  the first grid AR to the last beat.
- Delivery to the grid store and the done report: 4 cycles.

The sum is 8,627 cycles, so DESC_LEAD_MIN = 8,704 (34 x 256), which leaves
77 cycles. The full-load test at this value with every latency at 983 cycles
ends its last grid 78 to 126 cycles before the grid deadline. AR or R stalls of the interconnect add to it one for one. The
default of 16,384 leaves 7,680 cycles for them.
