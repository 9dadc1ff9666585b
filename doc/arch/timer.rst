Timer
-----

``tba_timer`` keeps every time base with counters and equality compares.
There is no divide or modulo on signals. The time bases are:

- ``out_time``, a 32-bit free-running output-time count, loaded at the lock
  with ADVANCE + L_OUT + 1 - FRAME_CYC, the value it must have one cycle after
  the pulse.
- The position of output time in its frame (23 bits) and in its subframe (19
  bits), with the subframe and SFN counters behind ``o_frame_status`` and
  ``o_out_sof``. Before the first frame start the frame position runs through
  the unused part of the frame before it, so it needs no separate countdown.
- ``ahead``, the record-time position in the frame plus the record pipeline
  latency (4 cycles), loaded at the lock with ADVANCE + L_OUT + LOOKAHEAD + 5.
- The pulse position, cleared at the lock, for the pulse check.

The lock cycle p uses ``i_frame_pulse`` combinationally: ``o_lock`` and
``o_locked`` follow it in the same cycle, and the counters load at the end of
that cycle. These two outputs are the only unregistered ones.

Symbol sequencers
~~~~~~~~~~~~~~~~~

Each carrier has a sequencer holding its next symbol: start position in the
record frame, record frame base (output time), SFN, subframe, symbol, Ts
offset in the subframe and the CP type of the current subframe. The symbol
enters the record pipeline when ``ahead`` equals its start position.
Carrier 1's match is delayed one cycle, so carrier 0's record leaves at record
time T and carrier 1's at T + 1, and both share one pipeline. The two can
never collide, because starts are multiples of 16 cycles.

The sequencer advances from stage A of the pipeline. It adds the symbol length
times 16 to the start position and the length to the Ts offset, and wraps the
symbol, subframe and frame at their last values. The CP type is read from the
frame bank at symbol 0 of each subframe and kept for the rest of the subframe,
so the symbol grid of a subframe stays whole even if the configuration input
changes in mid-subframe.

Record pipeline
~~~~~~~~~~~~~~~

- Stage A registers the sequencer state and the frame bank fields: CP type,
  subframe type, the next subframe's type and CP type, enable, RB count,
  shifts, window length and both DwPTS values.
- Stage B computes the CP length, the symbol length, the Ts end of the symbol,
  the DwPTS of the subframe and T = base + position (the only 32-bit add).
- Stage C compares the symbol against DwPTS (starts inside, ends inside, next
  symbol inside) and takes DwPTS minus the offset.
- The output stage selects ``gate_len``, ``tx`` and ``last_tx`` and registers
  the record.

Commit and lock control
~~~~~~~~~~~~~~~~~~~~~~~

``o_commit`` is registered from the compare of ``ahead`` with the frame end
minus 17 plus the pipeline latency, and the commit request. A three-state
machine (unlocked, locked, flush) handles lock, relock and the flush wait. An
11-bit counter holds the flush for FLUSH_DRAIN (1,024) cycles before
``i_flush_busy`` is looked at, because the busy outputs cover only the units
up to the CP unit and the old stream must also leave the DUC, the mixer with
its antenna delay and the peak cancellation before the next lock. A relock
clears the pipeline valid bits, so no record follows it.

The package constant TIMER_LEAD (32 cycles) reduces ADVANCE_MAX so that the
commit point of the first frame (16 cycles before its first record time) is
always after the lock.
