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
  section check takes two stages. The first registers everything the RB
  count does not decide: the field bits, the bytes left after a section of
  numPrbu PRBs, and for numPrbu 0 the bytes left plus startPrbu PRBs. The
  second compares startPrbu and the section's end with the RB count and, for
  numPrbu 0, the bytes left plus startPrbu PRBs with the RB count's PRBs
  (count times 28 or 48). A PRB leaves in the cycle after its last byte
  arrives, through a 16-way byte multiplexer, and its BFP exponent is
  checked there.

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

The second stage runs in the verdict's own cycle, on the RB count that
``tba_fh_sym`` sends, so the section header that waits for the verdict is
decided with it and the PRB that ends in the held entry leaves one cycle
later. Later sections go through both stages in the two cycles after their
header, with no bubble at section boundaries.

The rate of minimum frames is set by the loop from one verdict to the next,
since ``tba_fh_sym`` takes one frame at a time. We measure it with every
entry already waiting in the FIFO:

=====================================================  ==========================  ======================
Run                                                    Frames                      Cycles per frame
=====================================================  ==========================  ======================
``tb_fh_parse:rate_service``                           60 bytes, 1 PRB             12.00 (line: 12.2)
``tb_fh_parse:rate_service_prb2``                      88 bytes, 2 PRBs            15.00 (line: 16.4)
``tb_fh_parse:rate_service_prb100``                    2,834 bytes, 100 PRBs,      358.96 (line: 435.2)
                                                       tagged, 355 entries
``tb_fh_chain:service``                                60 bytes, 1 PRB             12.00 (line: 12.2)
=====================================================  ==========================  ======================

``tb_fh_parse`` answers each query four cycles after it shows and no
earlier than eight cycles after the previous END item left the parser. The
loop is then as long as with the PRB unit and ``tba_fh_sym``, which take the
END item two cycles later and give the next verdict six cycles after that.
``tb_fh_chain`` has the three units themselves. For a one-PRB frame the 12
cycles are 3 from the verdict to the PRB item at the parser's output, 3 to
the answer of its claim, 3 to the answer of the END claim, and 3 to the next
verdict.
