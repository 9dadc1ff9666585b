Cyclic prefix and windowing
---------------------------

``tba_cpw`` is one slot pipeline shared by the eight streams. Every even
cycle it selects the sample of one stream that will be shown 17 cycles later,
so stage k of the pipeline always works on output time T - 17 + k and no
stream needs a sample counter. The sample's position in its symbol comes
from a subtraction of the symbol's start from T.

The unit is split into five modules:

=====================  ==============================================================
Module                 Contents
=====================  ==============================================================
``tba_cpw``            time base, frame marker, slot pipeline, overlap state, suffix
                       buffer, output beat and events
``tba_cpw_queue``      symbol queues, hand-over, queue state, free sequencer and
                       page-free port, ``o_busy``
``tba_cpw_bank``       table load, window banks, bank choice per stream, coefficient
                       read and gains
``tba_cpw_window``     window arithmetic
``tba_cpw_mul``        two-stage 16 x 17 multiplier
=====================  ==============================================================

The play record type and the queue and bank sizes are in ``tba_cpw_pkg``.

Symbol queues
~~~~~~~~~~~~~

Each stream has a ring of three entries holding the play record (start, CP
and gate lengths, ``last_tx``, zero or late, window length, pages) together
with three control fields:

- ``playable``, set while the symbol is waiting or playing,
- ``held``, the pages the symbol still owns,
- ``release``, the pages waiting for the free sequencer.

An entry is free for a new symbol once all three are clear, so a symbol that
finished playing can still be giving back pages while the next ones play. The
head pointer moves when the head's last sample is selected. A flush clears
``playable`` everywhere and moves every held page to ``release``.

Slot pipeline
~~~~~~~~~~~~~

=======  =====================================================================
Stage    Work
=======  =====================================================================
0        head entry of the slot's stream (24-to-1 select)
1        T - t_start in samples (28-bit subtract)
2        active, gate, window, overlap and ramp tests, body index, table
         indices (12-bit compares), bank choice of the stream
3        pool read request, normal free, queue and overlap state updates,
         first level of the table select (table and low tap bits)
4        second level of the table select, read request shown
5        gains: r or 1.0, f or 0, ramp gain or 1.0
7        suffix buffer read
8        pool data back, suffix buffer write
9 to 15  window arithmetic (``tba_cpw_window``)
16       output register load
=======  =====================================================================

The window arithmetic multiplies in two stages (two partial products, then
their sum), adds the two products in the next stage, and rounds and saturates
in the one after. The ramp gain is applied by a second multiply with its own
rounding stage. Six 16 x 17 multipliers are used, I and Q in parallel.

Overlap state
~~~~~~~~~~~~~

Three bits per stream carry the overlap across symbol boundaries:
``whole`` (the playing symbol was played from sample 0), ``chain`` (the
symbol that just ended may lend its suffix) and ``overlap`` (the playing
symbol takes a suffix). ``chain`` is set only at the last sample of a whole
symbol without ``last_tx``, and it lives for one slot, so any gap, late
start, flush or unlock cuts it.

The suffix buffer is one 512 x 32 single-port RAM (two 256 x 32 macros),
64 words per stream. Body samples 0 to 63 of every playing symbol are
written, with zeros where the gate is closed or the symbol is zero or late.
Reads happen in stage 7 and writes in stage 8, and slots are two cycles
apart, so a read and a write never fall in the same cycle.

Page frees
~~~~~~~~~~

A normal free comes from stage 3 when the body read of word 255 of a page is
issued, and owns the free port. Bulk releases are moved one entry at a time,
lowest stream and entry first, into a sequencer (a page list and an 8-bit
mask), which sends its lowest page in every cycle left free by normal frees.
Normal frees come at most every other cycle, so a release of eight pages
drains in at most 16 cycles once it reaches the sequencer, and all 88 pages
in at most about 200.

Frame marker
~~~~~~~~~~~~

A 23-bit counter follows output time + 17 within the frame. It is loaded when
that time reaches 0 (the first frame after a lock) or from ``i_out_sof``,
and an assertion checks the two agree. It marks sample 0 of every frame of
each stream for ``sof`` and for the bank switch in stage 2, one cycle before
the tables are read.

Window banks
~~~~~~~~~~~~

The window tables arrive on ``i_tbl_wr`` one tap per cycle, after every
commit of the register file. The port is registered first, so that only
26 flops see the short paths from the neighbouring block. The flat
2,048-bit table bus of the earlier design needed hold buffers on every bank
flop, which the layout could not place.

Each carrier has two banks of 64 x 16 bits and a ``latest`` bit. A load
writes the bank that is not the latest, and its last tap flips ``latest``.
Two bits per stream choose the bank for every slot:

==============  ===============================================================
Register        Meaning
==============  ===============================================================
``force_r``     bank in force on the stream; takes ``latest`` at the stream's
                sample 0 of a frame, and follows it on every slot until the
                first frame start after a lock
``symbol_r``    bank of the playing symbol, taken from the bank in force at its
                sample 0
==============  ===============================================================

The rising window, the falling window on the predecessor's suffix and the
ramp all read the symbol's bank, so a new frame's first symbol windows the
old frame's suffix with the new table. A symbol that was not played from
sample 0 has no overlap, and it reads the bank in force. All bits are
reset, and the banks are not.

The three reads (rise, fall and ramp) each select one of 64 coefficients of
the symbol's table. Stage 3 picks the table (a 4-to-1 select of 64 taps,
shared by the reads) and the low three tap bits in each group of eight taps
(eight 8-to-1 selects per read), and stage 4 picks the group. The gains are
formed in stage 5 and delayed to the window inputs.

A load must not write a bank that a stream uses. Once the frame marker
runs, the assertion ``a_bank_free`` checks this for the bank in force and
``a_symbol_bank_free`` for the bank of a symbol played from sample 0.
``a_load_order`` and ``a_load_last`` check the tap order and the ``last``
flag of every window table.

Storage
~~~~~~~

The suffix buffer holds 16,384 bits in two 256 x 32 macros. A Yosys count of
the elaborated unit gives 9,666 flip-flops, of which the symbol entries take
3,264 (24 entries of 136 bits), the window banks 4,096 and the table load
and bank choice 46.

Unit tests
~~~~~~~~~~

``dv/unit/cpw/tb_cpw`` drives ``tba_cpw`` with a real ``tba_pool``, whose
pages it writes through the pool's write port with random full-scale samples.
A model written from the interface rules predicts every beat (gate, sof and
data, bit exact) and the class and time of every page free. It also checks
that no page is read while free or freed twice, that every free follows the
page's last read, that every page comes back, the late-symbol events and the
queue depth seen at each hand-over.

==============  ===============================================================
Test            Content
==============  ===============================================================
basic           back-to-back normal CP on all streams, W from 0 to 64
cpmix           normal and extended CP in random order, truncated gates with
                and without ``last_tx``, gaps
zero            zero symbols between data symbols, ramps, queue filled to three
late            hand-overs at t_start - 97, - 96, inside the read-ahead and
                after the start
flush           flush in mid-symbol, a symbol offered during the flush, restart
queue           four offers at once to one stream, taken as the head finishes
frame           symbols across the first frame boundary after the lock, table
                switch and sof, and a load into the old frame's bank while the
                new frame's first symbols are in their overlap
switch          all eight streams across a frame boundary where both tables
                change, with overlap, ramps before the boundary and a symbol
                whose ramp-down falls after it; run with W = 64 and W = 24, and
                the frame's load ending exactly 17 cycles before the frame start
switch_matched  the switch run with raised cosines whose halves sum to exactly
                1.0, carrier 0 going from 32 to 64 taps and carrier 1 back, and
                equal full-scale samples on both sides of every overlap
unlocked        tables loaded only while unlocked, then once while locked before
                the first frame start, with symbols playing across that load and
                across the frame start
relock          flush in mid-symbol, unlock, a load while unlocked, relock and
                play with the new tables
reset           reset in mid-traffic, an offer in the first cycle after reset
==============  ===============================================================

The model drives every table through ``i_tbl_wr`` (window words with random
upper bits, then a pulse table), keeps each load with the cycle of its last
tap, and derives the table of every window product from the rules of the
specification. The switch runs fail unless enough overlap samples follow a
predecessor that played on another load and enough samples use a table no
longer in force. The matched run also requires every overlap of equal
inputs to give back its input within one LSB and no windowed sample to
saturate.
