Timer, output time and symbol records
-------------------------------------

The timer locks to ``i_frame_pulse`` and derives two time bases from it:
output time, which ``tba_cpw`` transmits against, and record time, in which
symbol records are issued. Everything it does is counted in cycles of the
491.52 MHz clock: a frame is FRAME_CYC = 4,915,200 cycles, a Ts sample 16
cycles and a DAC sample 4 cycles.

Lock
~~~~

- After reset the timer is unlocked. The first ``i_frame_pulse``, high in
  cycle p, locks it. ADVANCE and SFN_INIT are taken from their registers in
  cycle p.
- ``o_lock`` is high in cycle p only and ``o_locked`` is high from cycle p on
  until a relock. Both follow ``i_frame_pulse`` in the same cycle.
- Before the lock ``o_out_time`` may hold any value, and ``o_rec_valid``,
  ``o_out_sof`` and ``o_commit`` stay low.
- ADVANCE is limited to ADVANCE_MAX = FRAME_CYC - LOOKAHEAD - L_OUT -
  TIMER_LEAD, with TIMER_LEAD = 32, so the first record time of the first
  frame is at least 32 cycles after the lock.

Output time and frames
~~~~~~~~~~~~~~~~~~~~~~

- O0 = p + FRAME_CYC - ADVANCE - L_OUT is the output-time start of the first
  frame transmitted after the lock, the frame after the locking pulse. Its DAC
  time is p + FRAME_CYC - ADVANCE, because the back end adds exactly L_OUT.
- From cycle p + 1 on, ``o_out_time`` = cycle - O0 modulo 2^32. It is 0 at the
  first frame start, and frame k starts at output time k x FRAME_CYC.
- The first frame has SFN = SFN_INIT, and each later frame adds 1 modulo
  1024.
- ``o_out_sof`` is high for one cycle at every frame start in output time,
  from output time 0 on, while locked.
- ``o_frame_status`` = {subframe[3:0], sfn[9:0]} of output time. It reads 0
  while unlocked and before the first frame start.
- Record time = output time + LOOKAHEAD (65,536 cycles).

Symbols
~~~~~~~

A subframe is 30,720 Ts. A normal-CP subframe has 14 symbols with CP 160 Ts
for symbols 0 and 7 and 144 Ts for the others. An extended-CP subframe has 12
symbols with CP 512 Ts. A symbol with CP length L has L + 2048 samples. The CP
type of each subframe comes from bit s of that carrier's ``CAR_CP_MASK`` in
the frame bank. A symbol starting t Ts after its frame start has its start T
(output time of its first CP sample) at frame start + 16 t.

Subframe types come from ``TDD_PATTERN``: D transmits every symbol, U none
(code 3 counts as U), and S transmits up to its DwPTS length, which is
``DWPTS_NORM`` or ``DWPTS_EXT`` depending on that carrier's CP type in the
subframe. The gate closes at the DwPTS end even inside a symbol. A DwPTS of 0
transmits nothing, and one of 30,720 or more transmits the whole subframe. A
disabled carrier transmits nothing.

Symbol records
~~~~~~~~~~~~~~

There is one record per carrier and symbol, for every symbol, transmitted or
not. Carrier 0's record is issued (``o_rec_valid`` high for one cycle) in the
cycle whose record time equals T, carrier 1's one cycle later (record time
T + 1). The fields of ``sym_rec_t`` are:

==================  ============================================================
Field               Value
==================  ============================================================
car, sfn            carrier, SFN of the symbol's frame
subframe, symbol    position in the frame
cp_ext, cp_len      CP type of the subframe and L
t_start             T, output time
tx                  carrier enabled and at least one sample of the symbol sent
gate_len            samples sent from T: L + 2048 for a whole symbol, the rest
                    of DwPTS for a symbol cut by it, 0 when tx is 0
last_tx             tx and (gate_len < L + 2048 or the carrier's next symbol
                    is not sent)
first_of_frame      symbol 0 of subframe 0
n_rb, fft_shift,    the carrier's values in the frame bank of the symbol's frame
win_len
==================  ============================================================

The frame bank is read at record time T - 4 (carrier 0) or T - 3 (carrier 1).
For ``last_tx`` of the last symbol of a frame, the next symbol is symbol 0 of
the next frame judged with the current frame bank, because the next frame's
commit has not happened yet when the record is issued. If that commit then
disables the carrier, the record of the last symbol does not mark the end of
the transmission.

Commit
~~~~~~

At every record-time frame boundary F the timer checks ``COMMIT_REQ``:

- If the request is set in the cycle at record time F - 17, ``o_commit`` is
  high at record time F - 16. The frame bank holds the new values from record
  time F - 15, so every record of the new frame, the first one included,
  carries them.
- Cut-off: a ``COMMIT_REQ`` whose register update is at or before the cycle at
  record time F - 17 commits at F. A later one commits at the next boundary.
- The first boundary after a lock is the start of the first frame, and a
  request pending then commits there. No commit happens while unlocked or
  flushing.

Frame pulse check
~~~~~~~~~~~~~~~~~

After the lock a pulse is expected every FRAME_CYC cycles from p. A pulse in
any other cycle, or no pulse in an expected cycle, raises the ``pulse_err``
event for one cycle, in the cycle after. Each bad or missing pulse counts
once, and the time base goes on unchanged. The check runs from cycle p + 1
up to and including the cycle of a relock.

Relock
~~~~~~

A relock pulse in cycle r (from ``CTRL.RELOCK``):

- ``o_locked`` is low from r + 1 and ``o_flush`` is high in r + 1 only. No
  record, start of frame or commit is issued after cycle r.
- The timer does not look at ``i_flush_busy`` in cycles r + 1 to
  r + FLUSH_DRAIN, with FLUSH_DRAIN = 1,024. From r + FLUSH_DRAIN + 1 on, the
  first cycle with ``i_flush_busy`` low ends the flush, and the timer is
  unlocked from the next cycle. The earliest new lock is therefore in
  r + FLUSH_DRAIN + 2. A unit that has anything to flush must raise its busy
  output by cycle r + FLUSH_DRAIN + 1.
- The drain covers the back end, which ``i_flush_busy`` does not. The last
  beat of the old stream leaves the CP unit in cycle r + 2 and reaches the
  DAC port L_OUT = 509 cycles later, plus up to 4 x 63 cycles of antenna
  delay. Every sample of the old stream has therefore left the DAC unit, and
  no peak-cancellation pulse of it is running, before the next lock.
- A frame pulse before the flush ends is ignored, and so is a further relock.
- The next pulse locks the timer exactly as after reset, with a new p, a new
  O0, ADVANCE and SFN_INIT taken again.
- A relock while unlocked flushes in the same way. A relock and a pulse in the
  same unlocked cycle: the relock wins and the pulse is ignored.
