Receive timer and ADC ports
---------------------------

``tba_rx_timer`` runs ADC time. It fixes the word phase of the ADC port,
locks to ``i_frame_pulse``, counts ADC samples from each uplink frame start
and issues one ``rx_rec_t`` per carrier and received symbol. ``tba_adc``
takes the four antenna samples in the slots that the timer marks, fills a
missing sample with zeros and meters each antenna. Every count is in cycles of
the 491.52 MHz clock, and there is no divide or modulo on signals.

We number cycles by ADC port cycle. The timer registers its tick, so the
``o_tick`` of port cycle t is on the port in cycle t + 1. ``tba_adc`` registers
``i_adc_valid`` and ``i_adc_iq`` once, so the sample and its tick meet in
cycle t + 1, and the beat leaves in cycle t + 2.

Word phase
~~~~~~~~~~

A two-bit counter holds the cycles since the latest slot. While the timer is
not locked (unlocked, or flushing after a relock) every ``i_adc_valid`` makes
its own cycle a slot and restarts the count, and so does a valid in the lock
cycle itself. Without a valid, the fourth cycle after a slot is a slot. The
first cycle after reset is a slot, which sets the default phase. From the
lock on, valids no longer move the phase.

Lock and the first frame start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A three-state machine (search, track, drain) holds the lock. The first pulse
in search, cycle p, locks the timer. ``o_lock`` is high in cycle p only and
``o_locked`` from cycle p on. Both follow ``i_frame_pulse`` in the same
cycle, and are the only outputs that are not registered. A pulse during reset
does not show on ``o_lock``. RX_ADVANCE and SFN_INIT are taken in cycle p.
RX_ADVANCE above RX_ADVANCE_MAX (4,907,008) acts as RX_ADVANCE_MAX, so S0 is
always at least 8,192 cycles after the lock.

S0 is the first slot at or after p + 4,915,200 - RX_ADVANCE. Two independent
counts reach it:

- A 23-bit countdown is loaded in cycle p with 4,915,199 - RX_ADVANCE and
  stops at zero, which it reaches in cycle p + 4,915,200 - RX_ADVANCE. The
  first slot from then on is S0.
- The ADC index counts slots from the lock, wrapping at ADC_PER_FRAME - 1.
  In cycle p the latest slot, r cycles back (r = 0 if p is a slot), is given
  index (RX_ADVANCE - r) >> 2, or ADC_PER_FRAME - 1 if the difference is
  negative. The index then reaches 0 exactly at S0, and before S0 it counts up
  without wrapping. With RX_ADVANCE clamped the value is a constant,
  1,226,752 for r = 0 and 1,226,751 otherwise, chosen beside the subtract.

``sof`` needs both: the countdown at zero and the index at 0. An assertion
checks that the first slot after the countdown ends has index 0. Every later
frame start is a slot with index 0.

The tick of port cycle t carries ``aligned`` when the timer is locked at the
end of cycle t, that is from the lock cycle p up to, not including, a relock
cycle. Its ``idx`` is valid on slots. Between slots it holds the index of the
latest slot.

Frame counters and pulse check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SFN starts at SFN_INIT at S0 and adds 1 modulo 1024 at every later frame
start. A 17-bit count of the slots of a subframe moves the subframe number.
``o_frame_status`` is {subframe, SFN} of the tick, and 0 while unlocked and
before S0.

A second 23-bit countdown, loaded with 4,915,199 in cycle p and reloaded at
zero, marks the cycles p + 4,915,200 j. In every cycle from p + 1 up to and
including a relock cycle, a pulse in another cycle or no pulse in a marked
cycle raises ``o_evt.pulse_err`` in the next cycle. Nothing else changes.

Commit
~~~~~~

``o_commit`` is high in the cycle in which ``o_tick`` carries the slot of
index ADC_PER_FRAME - 4, while locked, if ``i_commit_req`` was high in that
slot's port cycle. That is 16 cycles before the ``o_tick`` that carries the
frame start. The register file updates the frame bank in the cycle after, so
``i_cfg`` holds the new bank 15 cycles before the frame start leaves the
timer. The first record of the frame reads the bank 12 cycles later, when
``o_tick`` carries index ADC_PER_FRAME - 1, and ``tba_adc`` takes its meter
settings with the frame start beat. A request that rises after the slot's
port cycle waits for the next frame. No commit happens while unlocked or
flushing, so a request pending at a relock is served at the first frame
start after the next lock. The slot of index ADC_PER_FRAME - 4 before S0 is
always after the lock, so the first frame can commit too.

Records
~~~~~~~

Each carrier has a cursor with its next symbol: SFN, subframe, symbol, start
t_sym in Ts from the frame start and the ADC index of the slot before the
start (4 t_sym - 1, with ADC_PER_FRAME - 1 for t_sym = 0). A symbol is taken
when ``o_tick`` carries a slot whose index equals the cursor's. It then runs
through three stages:

=======  ===============================================================
Stage    Work
=======  ===============================================================
1        the cursor with the bank fields of its carrier: CP type of the
         subframe, subframe type, enable, UPPTS, FFT_ADV, RB count,
         compression, FFT shifts
2        CP length, receive decision, ``last_of_sf``, CP - FFT_ADV
3        ``win_start`` = t_sym + CP - FFT_ADV (the only 19-bit add)
out      the record, for received symbols only
=======  ===============================================================

Carrier 0's record leaves in the cycle in which ``o_tick`` carries the
symbol's first slot (ADC index 4 t_sym). Carrier 1 is taken one cycle after
its hit and its record leaves one cycle later. Hits fall on slots, four
cycles apart, so carrier 0 never meets carrier 1 in the stages and at most
one record leaves per cycle.

The cursor steps from stage 1 by the symbol length (CP + 2048 Ts, times four
in ADC samples). After the last symbol of subframe 9 the start is 307,200 Ts,
whose slot index is ADC_PER_FRAME - 1 again, so the cursor needs no frame
compare. The step never reads the next frame's bank.

The receive decision follows the specification with these choices for values
the register file should not pass: an RB count outside 6 to 100 disables the
carrier, pattern code 3 counts as U, and UPPTS 3 acts as 2. Symbols of a U
subframe are all received, and an S subframe receives its last UPPTS symbols
under its own CP type. ``last_of_sf`` marks the last symbol of the subframe,
which is the last received one in U and S subframes alike.

Relock and flush
~~~~~~~~~~~~~~~~

A relock pulse in cycle r, while not flushing:

- ``o_locked`` is low and ``o_flushing`` high from cycle r + 1. No record,
  frame start or commit leaves after cycle r: the stage valid bits clear, and
  the tick of cycle r is no longer aligned.
- A 10-bit counter, loaded with 1,023 in cycle r, reaches zero in cycle
  r + 1,024. The flush ends in the first cycle e, from r + 1,024 on, with
  ``i_flush_busy`` low. ``o_flushing`` is high from r + 1 to e, and the timer
  searches from e + 1, so the earliest new lock is in r + 1,025.
- A pulse or a relock during the flush is ignored. A relock and a pulse in
  the same unlocked cycle flush, and the pulse is ignored. The next lock
  starts over with a new p, RX_ADVANCE and SFN_INIT.

ADC ports
~~~~~~~~~

In the cycle of a tick with ``slot`` the registered port sample becomes the
beat, or zeros when the slot had no valid. The beat keeps the tick's ``sof``,
``aligned`` and ``idx``. ``o_evt.cadence`` is raised with the beat of a slot
without a valid (locked or not) and, while aligned, two cycles after a valid
outside the slots. During reset the port register and the beat valid are
cleared, so nothing is taken.

The meters are ``tba_meter``, the meter pipeline moved out of ``tba_dac``.
It serves ``N_CH`` channels that arrive one per cycle, with per-channel
accumulators. ``tba_dac`` uses one instance for its four antennas in turn, as
before. ``tba_adc`` gets all four antennas in the same cycle, so it uses four
single-channel instances. A meter takes ``meter_log2`` and ``clip_level`` at
the frame start beat, and uses ``i_cfg`` as it is before the first one after
reset. A beat's sample is in the meter outputs five cycles after the beat.

Verification
~~~~~~~~~~~~

``dv/unit/rxtimer/tb_rx_timer.sv`` runs both units together. A model written
from the specification and the cycles above computes S0 from the pulse, the
valids and RX_ADVANCE, the tick and beat of every cycle, the frame status, the
commit cycle, the pulse errors, every record of every frame (cycle and
fields) from the bank in force, the cadence events and the meters, and the
testbench compares all of them in every cycle.

===============  ================================================================
Test             What it shows
===============  ================================================================
fdd              FDD, both carriers with different CP masks, RB counts and
                 FFT_ADV, valid phase 2, two subframes of records (58)
tdd_uppts0..3    S subframes under both CP types, pattern code 3, a D subframe,
                 UPPTS 0 to 3, record counts checked against the frame plan
phases           RX_ADVANCE at every value modulo 16 against every valid phase,
                 clamped values, 0 to 3 and far values, RB counts 0, 5, 6, 100,
                 101, 127
commit           a request pending at the lock served at S0, a request in frame
                 0 served at the next frame start, SFN wrap, an early pulse,
                 every record of the frame (about 5 M cycles)
commit_edge      requests one cycle after and exactly at the cut-off, a request
                 pending across a relock, a relock in the commit slot
pulses           early, missing and late pulses, time base kept into frame 1
relock           relock while unlocked, busy past the drain and ending with it,
                 ignored pulses and relocks, relock with a record in each stage
reset            reset in mid-run, a pulse and a valid in the first cycle after
                 it, reset during a flush
cadence          missing and extra valids locked and unlocked, ADC stopped,
                 short meter windows and clears
random_s1..s3    random banks, advances, phases, events, relocks and resets
===============  ================================================================
