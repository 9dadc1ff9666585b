Symbol unit
-----------

``tba_fh_sym`` takes the place of the DMA's rings toward the scheduler. It
takes every symbol request, keeps the open symbols, binds each stream's slot,
answers the parser's header queries, grants the PRB claims, keeps the pending
and written masks, and sends grid done and grid error. It is split into
three modules:

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
``tba_fh_sym_tab``         the table of open symbols, descriptor answers, the seal
``tba_fh_sym_verdict``     query capture and the two-stage verdict
``tba_fh_sym``             slot state and binding, the open frame, claims, masks,
                           completion, seal decisions and reports
=========================  ==============================================================

The handshakes with the scheduler, the grid store, the parser and the PRB
unit:

===============================  ==========================================================
Port                             Rule
===============================  ==========================================================
``i_sym``, ``o_sym_ready``       a request waits while the entry of its seq is open; every
                                 symbol taken gets ``o_desc_res`` in the next cycle
``i_hdr``, ``o_hdr_res``         the parser holds its query until the one-cycle answer
``i_claim``, ``o_claim_ready``   the PRB unit holds its claim until the answer, which comes
                                 two cycles after it shows; ``o_claim_write`` grants
``i_prb_pend``                   the PRB unit has granted beats not yet written
``o_grid_done``, ``o_grid_err``  at most one of each per cycle, from registers
``i_job_zero``, ``i_slot_free``  registered on entry before they free a slot
``o_rb_written``                 the written masks, straight from the registers
===============================  ==========================================================

Symbol table
~~~~~~~~~~~~

The table is indexed by the scheduler's seq, so it has four entries per
carrier and a request writes entry (carrier, seq) without a search. Each
entry holds open and sealed flags, T, the tag (SFN mod 256, subframe,
symbol) and the RB count. ``o_sym_ready`` is low while the entry of the
request's seq is still open, so a symbol waits until the one before it with
the same seq has closed. Each symbol taken is answered in the next cycle
with a descriptor result of first RB 0 and the symbol's RB count, so the
scheduler's job covers every RB and the written mask decides which ones read
zero.

The seq after the newest one of a carrier marks the age order. Counting from
it, the first entry with a bit set is the oldest, which makes every "oldest
open symbol" of the binding and the seal a rotating priority pick over four
bits. The carrier's newest tag since the last flush is kept beside the table
for the verdict. A flush clears the table, and a request on the port in the
flush cycle or the next one is answered and dropped, because the scheduler
made it before the flush.

An entry closes when every stream of its carrier has finished with it and
none of their reports for it still waits. Its seq can therefore not come
back with a new symbol before the scheduler has the reports of the old one.

Seal
~~~~

``sealed_r`` must rise in the cycle where ``i_out_time`` equals
T - SEAL_LEAD, so that no grant or commit of the symbol happens in that
cycle or later. The comparison is split into three stages of one 32-bit
operation each: ``i_out_time`` is registered, SEAL_LEAD + 3 is added to it,
and every entry compares its T with the sum (``time_before``, modulo 2^32)
into ``sealed_r``. The 3 covers the three registers.

Slots and binding
~~~~~~~~~~~~~~~~~

==================  ===================================================================
State per stream    Meaning
==================  ===================================================================
bound, seq          the slot serves this symbol; frames of its tag can be on time
hold                a grid done is decided and the slot waits for the IFFT's read
fin (4 bits)        the stream has finished with the symbol of each seq: report
                    decided or job zeroed; cleared when the seq arrives again
written (100 bits)  RBs committed into the slot, ``o_rb_written`` to the grid store
any                 some RB was written by a grant
report              one decided report (done or error, its seq, whether it waits)
completion          a completion waiting for the report slot, with its seq
==================  ===================================================================

Bound and hold are never set together. In a cycle where the slot is neither
and its free pulse is not in this cycle, it binds to the oldest open symbol
of its carrier that the stream has not finished. A symbol whose report is
decided but not yet sent still counts as not finished, so the slot stays with
a sealed symbol until its report has gone. A zero notice for the stream
holds the binding off for one cycle, so that the zeroed symbol is never the
one bound.

The slot frees, and its written mask clears, on the grid store's free pulse,
on a zero notice for the bound or held seq, and on a flush. The reason of a
zero notice does not matter. It frees a bound slot and finishes the symbol
only if the symbol was open when the notice came, while a holding slot frees
on any notice of its seq. A sealed symbol with nothing written keeps its
slot until its grid error has been sent, since its job turns zero only then,
and the slot leaves it in the cycle of the send. A flush also clears the
open frame, the claim stages, the reports and the waiting completions.
``o_busy`` covers the flush and the cycle after it, waiting reports and
completions, and the report registers.

Verdict
~~~~~~~

A query is captured when no frame is open, or in the cycle that the open
frame's END is taken, and no completion waits, so one frame is open at a
time and the next verdict already sees the commit. The answer comes three cycles after the
capture.

- Stage 1 reads the frame bank in force and the slot. It finds whether the
  tag equals an open symbol's tag of the carrier (four compares), the format
  fault, the subframe type, the DwPTS length under the subframe's CP type,
  the symbol's start in Ts, and the reference symbol (the bound one, else the
  binding candidate, else the carrier's newest tag, which counts as done).
  All of it is registered.
- Stage 2 compares the start with DwPTS, orders the tag against the
  reference modulo 256, and looks at the slot again. An on-time answer needs
  the slot still bound to the reference seq, not sealed, not finished and not
  leaving it in this cycle, so a seal or a free since stage 1 turns the frame
  late.

The first rule that holds gives the verdict:

====  ==========================================================  ==========
Rule  Condition                                                   Verdict
====  ==========================================================  ==========
1     format fault and the tag is no open symbol's                FORMAT
2     not transmitted under the bank and the tag is no open       NOT_TX
      symbol's
3     no reference, or the tag ahead of it                        EARLY
4     the tag behind the reference                                LATE
5     the reference sealed, finished, or only the newest tag      LATE
6     the reference not yet bound                                 EARLY
7     the slot still bound to it in stage 2                       ON_TIME
8     otherwise                                                   LATE
====  ==========================================================  ==========

The open-symbol exception in rules 1 and 2 is needed because the frame bank
changes LOOKAHEAD before a frame's output start, which lies inside the
reception window of the last symbols of the frame before. Judged by the new
bank, their frames could read as a format fault (symbol 12 or 13 when the
subframe turns extended) or as not transmitted. A symbol's start follows the
timer: under normal CP symbols 1 to 13 start 16 Ts late and symbols 8 to 13
another 16 Ts, for the long CP of symbols 0 and 7.

Open frame and claims
~~~~~~~~~~~~~~~~~~~~~

The answer opens the frame with its stream, seq and RB count, and copies
the slot's written mask into ``mask_r``. The frame's grants set their bits
there, so ``mask_r`` holds written and pending bits together and is exactly
what a commit writes back. The frame is live when it is on time and its slot
is still bound to its seq in the answer cycle, and it stops being live when
the slot unbinds.

A claim is captured when both claim stages are empty. Stage A selects its
bit of ``mask_r`` (widened to 128 bits, zero above RB 99) and compares the RB
with the count. Stage B answers, two cycles after the claim first showed:

==================================================  ========================================
Claim at stage B                                    Result
==================================================  ========================================
PRB, frame live, RB below the count, bit clear      granted, bit set in ``mask_r``
PRB, frame live, RB below the count, bit set        refused, FH_DUPLICATE
PRB, any other case (sealed, finished, freed)       refused, not counted
END, good, frame live                               commit: ``mask_r`` into the written mask,
                                                    FH_ON_TIME
END, good, frame on time but no longer live         nothing written, FH_LATE
END, not good                                       nothing (the parser has counted it)
==================================================  ========================================

A frame counts as live at stage B only if its symbol is not sealed and not
finished and its slot has no free in that cycle.

Completion
~~~~~~~~~~

A commit completes its symbol when every RB below the count is set in
``mask_r``. The 100-bit test is split: ten registers each hold the AND of ten
bits, and the commit ANDs the ten. The registers lag ``mask_r`` by one cycle,
which is safe because an END is captured no earlier than the cycle after the
last PRB's answer, so its commit comes two cycles after that grant's bit is
in ``mask_r``. A completing
commit decides the grid done in its own cycle and moves the slot to hold, so
the next verdict already sees the slot holding. If the stream's report slot
is taken, the completion waits and queries are not captured meanwhile.

An RB count above the grid's 100 cannot come from a valid register setting,
but the unit takes it as the whole grid: the symbol completes when its 100
RBs are written, and the verdict still returns the count as it came. The
chunk test is written as an AND of terms rather than as an ``if``, so that
an unknown bit shows as unknown in simulation instead of being taken as
false (``tb_fh_sym:rb_above_grid``).

Seal decisions and reports
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stream decides one report at a time, when its report slot is empty. At
a seal, a stream whose slot is bound to the sealed symbol and has some RB
written decides grid done and holds its slot. Every other stream of the
carrier that has not finished with the symbol decides grid error: its slot
was bound to the symbol with nothing written, or was never bound to it
because it still held an older grid. A zero notice for a report's seq
cancels the report.

Reports leave one grid done and one grid error per cycle, lowest stream
first, from registers. A completion's report and a seal's report both wait
until the PRB unit has no write pending, so no beat lands in a slot after its
grid done. The flag is registered and shows a grant two cycles
late, so a cycle counts as clear when the registered flag is low and no grant
came in the two cycles before. No PRB of a sealed symbol is granted after the
seal, so one clear cycle releases every seal report. A stream with no grant
of its own since the last clear cycle has nothing in flight, and its report
waits at most four cycles, so that back-to-back PRBs of a frame of the other
carrier, which keep the flag high, cannot hold it past the grid deadline 96
cycles later. Each grid error sent counts one in FH_MISSING.

Storage
~~~~~~~

All state is in flops, 1,845 in synthesis (``make synth-tba_fh_sym``): the 800 written bits, the 100
bits of ``mask_r``, about 600 in the table (T, tag and RB count of eight
entries, the time pipeline and the newest tags), and the slot, frame, claim,
verdict and report state.
