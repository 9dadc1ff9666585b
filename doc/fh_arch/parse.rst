Frame parser
------------

``tba_fh_parse`` takes one FIFO entry per cycle and stalls only while a
frame's verdict is outstanding or the PRB unit is not ready. It is split into
three parts:

- ``tba_fh_parse`` holds the intake and ready, the frame state, the copy of
  the page settings taken at each frame's first beat, the verdict query, the
  frame-end stage that picks the outcome in step order, the sequence numbers,
  and the output register with one extra slot for an END item.
- ``tba_fh_parse_hdr`` captures the header fields of beats 0 to 3 and makes
  the checks of steps 5 to 10, the eAxC match among them, and decides
  whether the query goes out.
- ``tba_fh_parse_walk`` walks the sections. It keeps the last seven beats in
  a 56-byte shift register moved by 8 bytes per entry, and a small tracker
  follows where the current header or PRB ends, so one beat can hold the
  tail of one item, a whole section header and the start of a PRB. The
  section check takes two stages: the PRB count and the section's length
  (count times 28 or 48), then the comparison with the payload left. A PRB
  leaves in the cycle after its last byte arrives, through a 16-way byte
  multiplexer, and its BFP exponent is checked there.

The parser keeps one END slot beside its output register, so it relies on
``tba_fh_sym`` to answer no query while an earlier answered frame still owes
its END, and asserts it (``a_owed_bound``). Only P below 12 holds back the
query among the length rules. A frame whose
message would end past 9,216 bytes is queried and closed with a failing END,
because its length is known only at its last beat. An exponent above 7 ends
the PRB items of the frame at that PRB, so the PRBs before it are written but
never marked. A flush withdraws an outstanding query, and ``tba_fh_sym``
drops it on the same flush. ``o_busy`` leaves out a frame that is open but
idle, since a stream that stops in mid-frame would otherwise hold a relock
flush forever.

Twenty minimum frames back to back take 240 cycles, 12 per frame with the
verdict four cycles after the query, and a tagged frame of 100 BFP PRBs (355
entries) takes 359 or 360 cycles, with no bubble at section boundaries.
