Cyclic prefix, windowing and gating
-----------------------------------

``tba_cpw`` plays the symbols that ``tba_sched`` hands over, reading each
symbol's samples from its eight pool pages, inserting the cyclic prefix,
windowing the symbol edges and gating the result. It serves the eight streams
in fixed slots, one 30.72 Msps sample per stream every 16 cycles.

Output slots
~~~~~~~~~~~~

- While ``i_locked`` is high, ``o_beat`` is valid in every cycle whose output
  time is even, carrying stream s = out_time[3:1]. Valid beats start with the
  first even output time at least two cycles after ``i_lock``. While unlocked
  ``o_beat.valid`` is low.
- Sample n of a frame (counted in 30.72 Msps samples from the frame start) of
  stream s is shown in the cycle with out_time = 16n + 2s.
- ``o_beat.sof`` is set on sample 0 of every frame of each stream, so stream
  s shows it 2s cycles after ``i_out_sof``.
- Before the first frame after the lock and wherever no symbol is playing,
  beats are valid with gate 0 and zero data.

Symbol hand-over
~~~~~~~~~~~~~~~~

``i_play``/``i_play_valid``/``o_play_ready`` is a valid/ready handshake. An
offer must be held until it is taken. ``o_play_ready`` depends on the stream
of ``i_play`` (a combinational path from ``i_play.id.stream``): each stream
holds the symbol playing and up to two symbols waiting, and a stream's offers
must arrive in time order. An offer to a full stream is taken 13 cycles
before the playing symbol's last sample is shown, or later if that symbol
still has released pages waiting to be freed.

``t_start`` must be a multiple of 16, and ``gate_len`` at most
``cp_len`` + 2048.

A symbol taken in cycle a is late if a > t_start - CPW_READAHEAD (compared
modulo 2^32). A late symbol frees all its pages at once, plays as a zero
symbol with its gate, and raises ``o_evt.late_sym`` one cycle after the
hand-over. Zero symbols can be late too and are counted the same way.

A symbol taken after t_start + 2s - 18 misses every sample selected in or
before the cycle it was taken (sample j is selected at
t_start + 16j + 2s - 17): those samples go out with gate 0. Such a symbol takes no overlap with its predecessor and gives
none to its successor.

Samples
~~~~~~~

Sample j (0 <= j < L + 2048, L = ``cp_len``) of a symbol on stream s is shown
at out_time = t_start + 16j + 2s. It reads body index (j - L) mod 2048, so the
CP (j < L) is read from index 2048 - L + j. Body index n lives in
``pages[n / 256]``, word n mod 256.

- Gate. ``o_beat.gate`` is 1 for j < ``gate_len``. Outside the gate the data
  is exactly zero.
- Zero and late symbols. The body reads as zero, and windowing still applies,
  so the previous symbol's suffix overlaps into the first W samples.
- Windowing. W = min(``win_len``, 64) of the symbol. With the symbol's own
  coefficient table c[i] (u1.15, see Window table), the rising window is
  r[i] = c[i] and the falling window f[i] = c[W - 1 - i] for i < W. The
  first W samples are

  y[j] = round(r[j] x[j] + f[j] p[j]),

  where p[j] is body sample j of the previous symbol on the stream if there is
  overlap, and 0 otherwise (ramp-up).
- Overlap. A symbol overlaps its predecessor if the predecessor ended exactly
  at t_start, had ``last_tx`` = 0, and both were taken in time to play their
  first sample. The predecessor's body samples 0 to 63 are kept with the value
  they had inside its gate, and zero for a zero or late symbol or outside its
  gate.
- Ramp-down. A symbol with ``last_tx`` = 1 multiplies its samples with
  ``gate_len`` - W <= j < ``gate_len`` by c[``gate_len`` - 1 - j], after the
  overlap step. Nothing is sent after the gate end.
- Rounding. Every window product or product sum is rounded to s2.13 as
  floor((v + 2^14) / 2^15), round half up, then saturated to
  [-32768, 32767]. A sample with both overlap and ramp-down is rounded twice.
  Samples outside both keep their pool value exactly. There is no saturation
  event. With c[i] + c[W - 1 - i] <= 1 and c[i] <= 1 for i < W, no sample
  saturates, at a frame start too.
- Window table. Each stream takes the latest complete table of its carrier
  (see Table load) at its own sample 0 of every frame, and that table is in
  force until its sample 0 of the next frame. A symbol uses the table in
  force at its first sample for its rising window, its falling window on
  the previous symbol's suffix and its ramp-down. The first W samples of
  the first symbol of a new frame are therefore
  y[j] = round(c_new[j] x[j] + c_new[W - 1 - j] p[j]), so a table with
  c[i] + c[W - 1 - i] = 1 keeps the overlap weights summing to 1 across a
  change of table or W. The last symbol of the old frame, ramp-down
  included, uses only the old table, even where it runs past the frame
  start.
- Before the first frame start after a lock, the table in force is the
  latest complete one at each sample, a load being complete for samples
  shown 17 or more cycles after its last tap. A symbol taken too late to play its
  first sample also uses the table in force at each of its samples.

Table load
~~~~~~~~~~

``i_tbl_wr`` carries one table tap per cycle while ``valid`` is high. Taps of
``TBL_WIN0`` and ``TBL_WIN1`` are the coefficients c[``tap``] of carrier 0
and carrier 1, u1.15 in bits [15:0] of ``data``. The upper bits and every
``TBL_PULSE`` tap are ignored. Each carrier has two banks. A load writes the
bank that is not the latest complete one, and the tap with ``last`` makes
that bank the latest.

The sender must keep these rules:

- A table is sent as taps 0 to 63 in consecutive cycles, with ``last`` on
  tap 63 and on no other tap. A load can start again from tap 0 before it
  ends, and the new load then replaces it.
- The last tap of a load must be on the port at least 17 cycles before the
  frame start that is to use it, that is, at out_time <= 4,915,200 f - 17
  for frame f.
- The bank being loaded must not be in use. While locked, a carrier can
  therefore take at most one load between two frame starts, and a load must
  not begin before every symbol that started in the previous frame has
  ended.
- While unlocked, loads can follow each other at any rate.

Page reads and frees
~~~~~~~~~~~~~~~~~~~~

- Reads. The read of sample j is requested on the pool port at
  out_time = t_start + 16j + 2s - 13, one read per gated sample of a data
  symbol, and none for zero or late symbols or outside the gate.
- Normal frees. A page is freed after its last read, which for every page is
  its body read of word 255 (pages holding CP samples are read twice and go
  only after the body read). That free is shown one cycle after the read
  request, at out_time = t_start + 16j + 2s - 12.
- Bulk frees. At the gate end of a truncated symbol, at
  out_time = t_start + 16(gate_len - 1) + 2s - 14, its unread pages are
  released. A late symbol releases all eight pages in the cycle it is taken.
  Released pages leave one per cycle in cycles not used by a normal free, in
  an order that is not specified, all within 300 cycles of the release. A
  release with no other one pending shows its first page three or four
  cycles after the release.
- ``o_page_free_valid`` carries at most one page per cycle, and every page of
  a data symbol is freed exactly once. A zero symbol has no pages.

Flush
~~~~~

While ``i_flush`` is high every symbol held is dropped and its unfreed pages
are released, and a symbol taken during the flush is dropped at once. Beats
shown from two cycles after ``i_flush`` rises carry gate 0 and zero data
until new symbols play. The overlap chain is cut, so the next symbol ramps up
from zero. ``o_busy`` is high while any page is held or waits to be freed,
and falls after the last free.

Events
~~~~~~

=============  ==============================================================
Event          Raised
=============  ==============================================================
``late_sym``   one cycle after a late symbol is taken, unless dropped by a
               flush
=============  ==============================================================
