Receive block verification
==========================

The receive block is checked by unit testbenches of its harder units and by
one top-level testbench, all self-checking, in both simulators, with
assertions on and, in Verilator, from a random initial state. Expected values
come from the specification, through models written apart from the RTL.

Top-level testbench
-------------------

A run of ``tb_rx_top`` has three steps, which the test runner starts from the
run list:

1. ``dv/rxmodel/rx_stim.py`` (the pre-run step) draws the settings from the
   seed and the run's keys, and writes the register writes, the ADC samples
   and the timing facts into the run folder. The uplink signal of each
   carrier and antenna is random QPSK, 16QAM or 64QAM on every subcarrier
   with the half-subcarrier shift and the CP of each subframe, built at
   30.72 Msps, resampled to 122.88 Msps with a long filter of its own,
   shifted to the carrier's offset, summed and quantized to 16 bits at about
   -10 dBFS (complex rms 10 dB below 32,768 LSB). PRACH runs add Zadoff-Chu
   preambles at a known delay.
2. The testbench plays the case. Plain classes with mailboxes and tasks
   drive the AXI4-Lite writes, the frame pulses (with stray and missing
   ones on request), the ADC ports (with withheld and extra valids), and a
   DDR write slave with a random latency of up to 983 cycles (2 us), random
   back-pressure on AW and W, SLVERR injection on a data or header burst,
   and a queue that is dropped on reset. A software model polls PROD or
   waits for the interrupt, reads each published slot from the slave's
   memory, dumps it and advances CONS at the rate the test sets. A
   transaction-level model predicts from the register writes, pulses and
   resets every slot: ring, index, address, the sixteen header words,
   sequence number, statuses, block sizes, and every drop with its reason.
   The scoreboard compares the dumped slots and the write trace with it and
   checks the counters, interrupt bits, producer indices and sequence
   numbers at the end.
3. ``dv/rxmodel/check_rx.py`` (the post-run step) runs the double-precision
   model on the ADC samples that were driven (NCO, the listed half-band
   coefficients through ``resample_poly``, gain, window, rotation,
   ``numpy.fft`` with 2^-S, the compression rule, and the PRACH path) and
   checks every bin of every slot against the per-bin bound of the Accuracy
   section, every symbol and repetition at 60 dB or more, compressed RBs
   against their bound and the smallest-exponent rule, and for PRACH the
   preamble's delay found by correlation over the returned bins.

Port assertions in the testbench check the AXI4 rules (stable payloads,
16-byte INCR bursts of at most 64 beats, no 4 KiB crossing, at most eight in
flight, WLAST, W in address order), that no write leaves the header or an
antenna block of the slot being written, that a header goes out only after
every data response of its slot, and that no transfer is taken while reset is
low. A page census checker bound into the block checks that no pool page is
written or read by a stage that does not own it and that no page is freed
twice.

Test plan
---------

===================  ==================================================================
Run                  What it shows
===================  ==================================================================
smoke                both carriers at 100 RBs, uncompressed, a few symbols
full_accuracy        100 RBs on both carriers, normal and extended CP across subframes,
                     QPSK, 16QAM and 64QAM, every symbol at 60 dB or more
comp, comp_one       compressed RBs on both carriers or one
crand_s1 to s4       random settings, RX_ADVANCE at several phases mod 4 and mod 16,
                     ADC valid phases 1, 2, 3 and 0, random bus timing
tdd_uppts1, 2        TDD with one and two UpPTS symbols
cp_change            normal to extended CP under write back-pressure
reconfig_relock      6 to 100 RBs and compressed to uncompressed across a relock, with
                     strides too small: slot-size drops, no write outside a slot
reconfig_ok,         the same change at a real commit at the frame boundary while the
reconfig_small       other carrier runs, with strides that hold (release) and too small
ring_full            a stopped, then slow consumer fills the ring, then recovery
slverr_data          SLVERR on a data burst: bus-error status, slot published
slverr_hdr           SLVERR on a header: nothing published, ring ERROR, restart
overrun,             write stalls that exhaust the pool and back up the job queue:
overrun_long         lost antennas, refused symbols, overrun counter, recovery
relock               relock with windows, jobs and writes in flight, then a new lock
reset_mid            reset with writes outstanding, an access in the first cycle after
                     reset, then a clean run
cadence              withheld and extra ADC valids: zeros in the model, cadence counter
pool_high            aligned carriers with write back-pressure: fewest free pages against
                     the bound of the pool section
pool_worst           the worst case of the pool size derivation: format 2 on both carriers
                     ending just after the last windows of a frame, FFT_ADV rising by 127
                     at the next frame start and a 2 us write stop in every job. The run
                     checks each condition on the block's jobs, then the high-water mark
                     and that nothing is lost
prach0 to prach4,    every PRACH format on both carriers, bins and detection; format 0
prach, prach_load    in every subframe with all eight streams receiving every symbol
prach_x2             formats 1 and 3 in subframe 9 with a commit that changes the PRACH
                     settings at the next frame start
sat_one              a tone saturates the FFT in one symbol of one stream, every other
                     job stays below 0.75 of full scale: saturated bits and FFT counter
sat_neighbours       the same in four symbols of four streams of aligned carriers, so
                     that jobs of both carriers run back to back with the saturating one
sat_prach            the saturating jobs end their symbol times while the repetitions
                     of a format 2 occasion finish, so a PRACH job follows each
sat_early            aligned carriers, no shift before stage 6 and a tone 32 times full
                     scale, so that the job saturates from its first stages on
prach_ring_full      a PRACH ring of two slots that software leaves unread: the second
                     occasion finds it full (no write, counter, interrupt), the third
                     is written after software reads, with the next sequence number
prach_relock,        relock just after the first repetition of format 2 on both
prach_relock_mid     carriers, or in its middle: no slot of the cut occasion, every
                     page back, then a new lock with format 0
prach_skip           formats 2 and 3 with occasions inside the running ones: the skip
                     counter as each record arrives, only the running occasions' slots
===================  ==================================================================

``reconfig_small``, ``prach_x2`` and ``pool_worst`` take a frame or more (5
to 7 million cycles), so the landing list runs the first two in the team's
simulator alone and ``pool_worst`` in Verilator alone, where its cover bin
counts. The run
marked release, ``reconfig_ok``, stands in ``tb_rx_top.release``, which
``make rx-release`` and ``make regress`` run.

Units
-----

====================  ======================================================================
Testbench             Reference and cases
====================  ======================================================================
``tb_rx_regs``        cycle model of the register map: reset values, strobes, shadow and
                      frame bank across commits, ring gating, counters, interrupt, resets
``tb_rx_timer``       independent model of S0, ticks and records: FDD, TDD with UpPTS,
                      all phases of RX_ADVANCE against all valid phases, commits, pulses,
                      relock, reset, ADC cadence and meters
``tb_ddc``            double-precision model of the down-conversion with a per-sample bound
``tb_rxwin``          windows and pages read back through the pool, FFT page returns,
                      PRACH jobs held in window tails, lost windows, refused symbols,
                      flush, reset
``tb_rxfft``          double-precision FFT, exact cases, back-to-back jobs, packed bins
                      and page returns at 6 to 100 RBs and every PRACH format,
                      saturation status of each job next to saturating neighbours
``tb_rxdma``          reference memory image of every slot with a DDR slave model
``tb_prach``,         double-precision PRACH model per format, occasion list from the
``tb_prach_occ``      rules, skipped occasions, exhaustion, refused repetitions
====================  ======================================================================

Write master proof
------------------

``formal/rxdma.sby`` checks the write master ``tba_rxdma`` with its intake,
rings, write buffer and AXI engine as they are in the RTL. The harness
``formal/tba_rxdma_fv.sv`` drives the block port, the ring ports and the AXI
slave side freely within the assumptions below, and a bookkeeping model,
``tba_rxdma_order_model`` (in ``dv/unit/rxdma``), follows the slots, the
committed bursts and the responses. The model classifies every address
phase as the oldest committed data burst, as the header of a ring's latest
slot (the address ``BASE + PROD x SLOT_STRIDE`` taken when the slot started)
or as stray, and it routes each response to its burst by the address order. It
reads four signals inside the master: the slot start, the end of each block,
its antenna, and the commit of each data burst with its address and length.

The properties:

- ``p_hdr_after_data``: a slot's header address goes out only when all four
  blocks of the slot are in, no flush cut the slot, no earlier header of the
  slot was sent and every data burst committed for the ring has its
  response. ``p_one_slot`` holds a ring to one slot at a time,
  ``p_b_data_known`` allows no data response for a ring without a burst, and
  ``p_no_stray`` allows no address that is neither a committed burst nor a
  header of an open slot.
- ``p_hdr_slot``, ``p_prod_step``, ``p_prod_hold`` and ``p_prod_clear``: the
  header's response comes while PROD is still the slot's index. PROD moves
  in the cycle after a header OKAY of its ring, by one modulo SLOTS, with the
  sequence number, and otherwise only to zero by a clear. ``p_publish_sf`` and
  ``p_publish_prach`` allow a slot event only after a header OKAY.
- ``p_err_stop`` and ``p_err_quiet``: in the cycle after a header SLVERR or
  DECERR the ring is ERROR, PROD and the sequence number are unchanged and no
  slot event is raised. From then on the ring starts no slot and no address
  of it goes out until ``i_ring_run`` of that ring rises again.
- ``p_drain`` and ``p_drain_bound``: in the first cycle of a flush the model
  counts the work owed (the beats of bursts committed or presented and not
  yet sent, four beats per header still due, and the address phases still to
  present) and sets a budget of one cycle per beat, three per address phase
  and two more. Once the master has had that many cycles of its own in the
  flush (cycles in which it does not wait for a low AWREADY or WREADY or for
  a response), it presents neither AW nor W until the flush ends. The budget
  never exceeds DRAIN_CYC = 128 cycles. At full size at most 81 beats (the
  64-beat write buffer, the beat in the W register and four headers) and
  ten address phases (four queued bursts, the one being presented, counted
  twice in its first cycle, and four headers) can be owed, which gives at
  most 113.
- ``p_w_burst`` and ``p_w_last``: no W beat is presented unless an address
  phase was presented whose burst is not yet complete, and WLAST comes with
  exactly the last beat of the burst of that address. ``p_burst_4k``,
  ``p_aw_fields`` and ``p_w_strb``: at most 64 beats, 16-byte aligned, no
  4 KiB crossing, size 16 bytes, INCR, ID 0, cache 0011, prot 000, full
  strobes. ``p_in_flight``: at most eight bursts between the AW and the B
  handshake, and ``p_queues``: at most eight bursts in each of the model's
  queues. ``p_bready`` and ``p_reset_quiet``: BREADY is high out of reset,
  and no valid or ready is high in reset.

Assumed of the neighbouring units:

- the packer holds a block record stable until it is taken, gives it the
  beat count of its job (3N, (7N + 3) / 4, 210, 35, or 0 when lost) and
  offers the blocks of each ring in antenna order 0 to 3, from antenna 0
  again after a flush
- the slave answers with ID 0, and only a burst whose address and last beat
  were both taken, in order

The sizes are cut down as follows. Symbol blocks have 1 or 2 RBs (2 to 6
beats), and PRACH blocks are lost, so the PRACH rings make slots with headers
only. Each ring has two or three slots, strides up to 8 KiB in multiples of
64 bytes, a base below 4 GiB and at least 24 KiB below the next ring's, and
a consumer index below SLOTS. The settings do not change after reset, and
the reset is applied once, in the first cycle. The write buffer's RAM and
its output registers and the W data register are cut out, since no property
reads data. The antenna count, the ring count, the queue depths and the
widths come from the packages and are full size.

Results of ``make formal-rxdma``, whose three tasks run side by side:

.. list-table::
   :header-rows: 1

   * - task
     - result
     - wall time
   * - ``prove``, k-induction at depth 5
     - PASS, unbounded, for the AXI write rules only (``p_w_burst``,
       ``p_w_last``, ``p_burst_4k``, ``p_w_strb``, ``p_in_flight``,
       ``p_bready``, ``p_reset_quiet``). ``p_aw_fields`` holds by
       construction, since the fields are constants.
     - 4 s
   * - ``bmc`` (``abc bmc3``), depth 28
     - PASS, every property through step 28. Before the restart fix below,
       ``p_err_quiet`` failed at step 27.
     - 234 to 250 s
   * - ``cover``, depth 28
     - PASS, 3 of 3 reached: a flush drained with bursts owed at its start
       (step 21), a header error stop and a published slot (step 26)
     - 48 s

The bounded check found one fault of the RTL, since fixed:

- Stimulus: the run bit of a ring rises in the cycle before a header error
  response of that ring arrives, for example when software starts a
  STOPPING ring whose last header is in flight, and a first block of the
  ring waits at the intake. Expected: the ring goes to ERROR and starts no
  slot until its run bit rises again, since the rise came before the error.
  Seen: the ring saw the run level two cycles late, took that rise as a
  restart, left ERROR in the next cycle and started the waiting slot
  (step 27). The register file drops its run bit on ERROR, but only after
  the ring had left it.
- Fix: a ring in ERROR takes a rise of the delayed run level as a restart
  only from its fourth cycle in ERROR. The register file drops RUN from the
  second cycle after the error, so a rise written before that no longer
  counts.

The unit run ``tb_rxdma:err_run_race`` drives this case in simulation. Ring
0 is stopped with its last header in flight and that header is answered
SLVERR. RUN is raised one cycle before the response, in its cycle, or one or
two cycles after it, and the testbench lowers RUN from the second cycle
after the response as the register file does, so the last of these writes
is lost. The next slot's first block either waits at the intake or arrives
zero to three cycles after the response. Each of the 20 cases starts from
reset and checks that:

- the ring reads ERROR in every cycle from the one after the response,
- no burst of the ring goes out and the waiting slot is dropped, since the
  ring is not running,
- PROD and RING_ERR_SLOT hold the failed slot's index,
- a later RUN write restarts the ring, and the next slot is written at the
  failed index and published.

The first fix, a restart only after a low run level inside ERROR, still
failed the ten cases with RUN raised in the response's cycle or one cycle
after it, because the delayed level was still low when the ring entered
ERROR. The ring now takes a rise of the delayed run level as a restart only
from its fourth cycle in ERROR, when the level it sees was written after
the register file's override, and all 20 cases pass. With the former
restart rule (any rise of the delayed run level) on a copy of the RTL, 15
of the 20 cases fail, the first with the ring running two cycles after the
response.

The whole target takes 274 to 291 s of CPU, above the three minutes we aim
for in CI, nearly all of it in ``bmc``. The induction of the AXI rules needs
lemmas (``h_*`` in the harness): the model's address, W and response queues
against the AXI engine's tag FIFO, W sequence and burst count, the W beat
count, the shape of every queued burst and of the intake's burst in
progress, the held block record, and the intake's block against its ring's
fill state and slot address. The header order, PROD, header error and drain
properties are bounded only. Their induction needs lemmas that tie the
model's slots to the ring phases and the tag FIFO entries, which are not
written. Without them k-induction at depth 12 fails in its induction step
from states the design cannot reach, and a PDR run (``abc pdr``) proved 8
of the 47 assertions in 7 minutes and was stopped. Depth 28 reaches the
first published slot of a ring, so a second slot of one ring, a full ring
and nine bursts in flight lie beyond it. The budget of ``p_drain`` is checked only for the work that
can be owed within that depth.

To check that each property can fail we ran the bounded check on copies of
the RTL with one line changed, and the changes to the AXI engine and the
intake also against ``prove``:

.. list-table::
   :header-rows: 1

   * - change
     - property that fails first, step
   * - header asked for without waiting for the data responses
     - ``p_hdr_after_data``, 23
   * - PROD advanced by a header error response too
     - ``p_err_stop`` and ``p_prod_hold``, 26
   * - PROD advanced by two on a header OKAY
     - ``p_prod_step``, 26
   * - header error leaves the ring STOPPED instead of ERROR
     - ``p_err_stop``, 26
   * - bursts not split at the 4 KiB boundary
     - ``p_burst_4k``, 18, and in ``prove`` the induction fails on
       ``h_in_len``
   * - W sequence started with no burst loaded
     - ``p_w_burst``, 2, also in the base case of ``prove``
   * - WLAST on the first beat of every burst
     - ``p_w_last``, 16, and in ``prove`` the induction fails on ``p_w_last``
   * - slot in DRAIN asks for its header
     - ``p_hdr_after_data``, 7
   * - intake commits bursts during a flush
     - ``p_drain``, 14
   * - nine bursts allowed in flight
     - not reached by depth 28. In ``prove`` the induction fails on
       ``h_levels``, the bound of bursts in flight, and simulation catches
       it (below).

The other properties
(``p_one_slot``, ``p_no_stray``, ``p_b_data_known``, ``p_hdr_slot``,
``p_prod_clear``, ``p_publish_sf``, ``p_publish_prach``, ``p_drain_bound``,
``p_aw_fields``, ``p_w_strb``, ``p_queues``, ``p_bready`` and
``p_reset_quiet``) were not the first to fail under any of these changes.

Every property also runs as a concurrent assertion in simulation. The
checker ``tba_rxdma_order_sva`` (in ``dv/unit/rxdma``) instantiates the same
model, is bound to ``tba_rxdma`` by ``dv/rxtop/tba_rx_binds.sv`` in the
top-level testbench and by ``dv/unit/rxdma/tba_rxdma_binds.sv`` in the unit
testbench, and names each assertion ``a_`` where the harness has ``p_``.
The induction lemmas are not carried over. It
also asserts the assumptions above as ``a_env_blk_hold``,
``a_env_blk_beats``, ``a_env_blk_order``, ``a_env_b_due`` and
``a_env_bid``. The cut-down sizes are not assumed there. With the checker
bound, the 17 runs of ``tb_rxdma`` before ``err_run_race`` and the ``tb_rx_top`` runs ``smoke``,
``slverr_hdr``, ``slverr_data``, ``ring_full`` and ``relock`` pass in both
simulators.

.. list-table::
   :header-rows: 1

   * - change
     - run
     - assertions that fire first
   * - nine bursts allowed in flight
     - ``tb_rxdma:random_s1``
     - ``a_in_flight`` of the checker and of the RTL in cycle 242,671, one
       cycle after the testbench's own count
   * - ERROR left while the run level is high
     - ``tb_rxdma:errors_s1``
     - ``a_err_quiet`` in cycle 9,431, about 190 cycles before the
       testbench finds a write outside every open slot
   * - ERROR left while the run level is high
     - ``tb_rx_top:slverr_hdr``
     - none of the checker. The scoreboard finds the ring not in ERROR at
       the end of the run.
   * - intake commits bursts during a flush
     - ``tb_rxdma:flush_s1``
     - ``a_drain`` in cycle 32,157, long before the testbench's idle check
       at the end of the run
   * - intake commits bursts during a flush
     - ``tb_rx_top:relock``
     - none. The run passes, so the relock run does not cut a block in
       flight.

Scheduler proof
---------------

``formal/rxsched.sby`` checks the receive scheduler ``tba_rxsched`` with its
two job queues, output register and flush drain as they are in the RTL. The
harness ``formal/tba_rxsched_fv.sv`` drives the pushes of the window and
PRACH units, the tail flag, the FFT's ready and every page port freely within
the assumptions below. A bookkeeping model, ``tba_rxsched_model`` (in
``dv/unit/rxsched``), keeps the jobs of each kind in push order and follows
them into the output register, to the FFT or into the drain. It reads
signals inside the scheduler: the two loads of the output register, the drop
of the drained job and the drain's page returns with their page. The
properties also read the queue counts and pops, the output register's valid
and the drain flag.

The properties:

- ``p_sym_queue`` and ``p_prach_queue``: each queue holds exactly the jobs the
  model has waiting, never more than 16, and takes no push while full unless
  its head leaves in that cycle. ``p_room``: ``o_sym_room`` and
  ``o_prach_room`` are 16 less the jobs waiting in the cycle before.
  ``p_live``: at most 17 jobs of a kind are held, the output register
  included.
- ``p_load``, ``p_out_held`` and ``p_job``: the output register is loaded only
  from a kind with a job waiting, is valid exactly when the model holds a job
  there, and offers the oldest job of its kind with its fields unchanged.
  Since every job leaves the model once, by a hand-off or a drop, no job is
  lost, duplicated or reordered within its kind. Symbol jobs are pushed in
  the order their windows finish, so they go to the FFT in that order.
- ``p_prach_behind_sym`` and ``p_prach_tail``: outside a flush drain, a PRACH
  job is loaded only when no symbol job pushed before that cycle waits, and
  not while ``i_sym_tail`` is high.
- ``p_flush_quiet``: no job is offered in the cycle after a flush cycle.
  ``p_hand_fresh``: no job the flush took goes to the FFT. ``p_drain_page``
  and ``p_drop``: the drain returns the pages of the dropped job in list
  order, none for a lost job, four for a PRACH job and eight for a symbol job,
  and drops only jobs the flush took. ``p_flush_clean``: once the flush and
  its drain are over, no job the flush took is held. A job is taken by a
  flush if it was held in a flush cycle or pushed in one.

The scheduler cannot tell records apart, so a record is seen as the four
jobs the window unit pushes for it. With the properties above, each of these
jobs reaches the FFT once or is dropped by a flush. That the window unit
pushes exactly one job per stream of an admitted record is checked by
``tb_rxwin``, not by this proof.

Assumed of the neighbouring units:

- the window unit promises the four entries of a record only while
  ``o_sym_room`` less its open promises leaves four, pushes a job only
  against an open promise and gives the promise back in the cycle after the
  push. It sees the flush a cycle late and then drops every promise but that
  of a push in that cycle. The PRACH unit does the same with
  ``o_prach_room``, for one or two repetitions at once
- symbol jobs carry ``prach`` = 0 and PRACH jobs ``prach`` = 1
- a flush lasts four cycles or more (the timer gives 1,024) and ends only
  after a cycle with ``o_busy`` low

Nothing is assumed of the FFT's ready, the tail flag, the takes, the returns
or the frees.

The sizes are cut down as follows. The page allocator is cut out, so its
ready, staged page and return ready are free inputs and the proof holds
whatever it answers. Jobs are compared on ``prach``, ``lost``, the stream,
two SFN bits and one bit of each page, because the scheduler only carries
the other fields. The allocator's free count and fewest-free figure are
therefore not checked here. The queue depths (16 each), the job width and
the widths of the counts come from the packages and are full size. The
reset is applied once, in the first cycle.

Results of ``make formal-rxsched``, whose two tasks run side by side:

.. list-table::
   :header-rows: 1

   * - task
     - result
     - wall time
   * - ``prove``, k-induction at depth 2
     - PASS, unbounded, every property
     - 55 to 67 s
   * - ``cover``, depth 16
     - PASS, 3 of 3 reached: a PRACH job waiting while a symbol job is
       loaded (step 4), a symbol job handed to the FFT (step 5) and a flush
       that drops a job with pages while two more are held (step 8)
     - 13 to 17 s
   * - ``bmc``, depth 12, run by name only
     - PASS, every property through step 12
     - 15 s

The whole target takes 74 to 92 s of CPU, within the three minutes we aim
for in CI. The induction needs lemmas (``h_*`` in the harness): each queue's pointers,
read register and register file against the model's jobs, the output
register and drain index against the model, the job kinds of the model's
entries, the idle flag, the flush marks against the drain, and each unit's
open promises plus the waiting jobs within the depth. With the whole job
compared, the induction step did not finish in 10 minutes and was stopped,
so the compared fields were cut down as above. A bounded check deeper than
12 steps is slow: depth 24 took 270 s of CPU with ``smtbmc bitwuzla``, and
``abc bmc3`` did not finish it in 10 minutes.

To check that each property can fail we ran the bounded check on copies of
the RTL with one line changed:

.. list-table::
   :header-rows: 1

   * - change
     - property that fails first, step
   * - free symbol entries one too many
     - ``p_room``, 2
   * - queue count leaves out the head register
     - ``p_sym_queue``, 4
   * - symbol head not popped when the output register is loaded in the
       cycle of a hand-off
     - ``p_sym_queue``, 6
   * - register file writes swapped between neighbouring entries
     - ``p_drop``, 5
   * - PRACH job loaded without the check of queued symbol jobs
     - ``p_prach_behind_sym``, 4
   * - PRACH job loaded in a window's tail
     - ``p_prach_tail``, 4
   * - hand-off taken during the drain
     - ``p_drop``, 6
   * - PRACH job drained with three pages
     - ``p_drop``, 7
   * - drain returns the page one slot on
     - ``p_drain_page``, 5
   * - job offered during the flush
     - ``p_flush_quiet``, 5
   * - idle flag leaves out the queued jobs
     - ``p_drain_page``, 10
   * - drain ends once the output register is empty, queued jobs left
     - none. With the flush held until the scheduler is idle, the change
       behaves the same.
   * - no symbol job loaded during the drain
     - none. The drain then never ends and the flush is held, which only a
       liveness property would catch.

``p_live``, ``p_load``, ``p_out_held``, ``p_job``, ``p_hand_fresh``,
``p_prach_queue`` and ``p_flush_clean`` were not the first to fail under any
of these changes.

Every property also runs as a concurrent assertion in simulation. The
checker ``tba_rxsched_sva`` (in ``dv/unit/rxsched``) instantiates the same
model with the whole job compared, is bound to ``tba_rxsched`` by
``dv/unit/rxsched/tba_rxsched_binds.sv`` in ``tb_rx_top`` and ``tb_rxwin``,
and names each assertion ``a_`` where the harness has ``p_``. It also
asserts the job kinds and the flush rules as ``a_env_sym_kind``,
``a_env_prach_kind``, ``a_env_flush_hold`` and ``a_env_flush_end``. The
admission checker ``tba_rxsched_admit_sva`` keeps the promise model of the
harness and asserts it as ``a_env_admit`` and ``a_env_push``. It is bound to
``tba_rxwin`` in both testbenches and to ``tba_prach`` in ``tb_rx_top`` only,
since ``tb_rxwin`` pushes its PRACH jobs from a model without promises. With
the checkers bound, the ``tb_rx_top`` runs ``smoke``, ``prach0``,
``prach_skip``, ``prach_relock``, ``prach_relock_mid``, ``relock`` and
``pool_high`` and the eleven runs of ``tb_rxwin`` pass in both simulators.

.. list-table::
   :header-rows: 1

   * - change
     - run
     - assertions that fire first
   * - job offered during the flush
     - ``tb_rx_top:relock``
     - ``a_flush_quiet``, in both simulators
   * - register file writes swapped between neighbouring entries
     - ``tb_rx_top:smoke``
     - ``a_job``
   * - free symbol entries one too many
     - ``tb_rxwin:stall``
     - ``a_room``
   * - PRACH job loaded without the check of queued symbol jobs
     - ``tb_rxwin:prach_path``
     - ``a_prach_behind_sym`` of the RTL and ``a_prach_behind_sym`` of the
       checker, in one cycle
   * - PRACH job loaded in a window's tail
     - ``tb_rx_top:prach0``
     - ``a_prach_not_in_tail`` of the RTL and ``a_prach_tail`` of the
       checker, in one cycle
   * - window unit admits a record with three free entries beside its
       promises
     - ``tb_rxwin:stall``
     - ``a_env_admit`` of the admission checker, before the queue overflows
       and the queue's ``a_no_overflow`` fires
   * - PRACH job loaded in a window's tail
     - ``tb_rxwin:prach_path``
     - none. The run passes and still counts 1,186 cycles with a PRACH job
       held in a tail, so that count does not show the tail rule at work.

Mutants
-------

Rows M32 to M47 of ``dv/mutants/mutants.tsv`` are the receive block's share of
the deliberate one-line faults, and test bug T04 of
``dv/mutants/test_bugs.tsv`` makes one window of one stream start a sample
late, which ``tb_rx_top:smoke`` must catch. ``make mutants`` runs them with the
rest.
