Scheduler
---------

tba_sched keeps every job in flops. The job table has 32 entries, one per
stream and table position, each with a state, a grid-complete bit and a
pending zero notice. A symbol table of eight entries (two carriers by four
positions) holds the record fields, the descriptor outcome and two deadlines
computed when the record arrives. The unit is split into the table and
deadline logic (``tba_sched``), the deadline-order choice (``tba_sched_edf``),
the hand-off and page return (``tba_sched_handoff``) and the page allocator
(``tba_sched_pages``).

Job states
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - wait
     - created, waiting for its grid, pages and turn
   * - run
     - taken by the IFFT
   * - done
     - IFFT finished, waiting for hand-off with its pages
   * - zero
     - zero job waiting for hand-off
   * - drop-run, return, drop
     - flushed while running, giving pages back, or owing only its zero notice

Deadline checks
~~~~~~~~~~~~~~~

The output time is registered once, and each cycle sixteen 32-bit
comparisons (grid and start deadline of each symbol) are registered again, so
no stage holds more than one 32-bit subtract. The ``grid_done`` input passes
two registers, which makes the grid check exact to the cycle. The start
deadline is stored two cycles early so that a job chosen in the last allowed
cycle is still taken by T - START_LEAD.

Deadline order
~~~~~~~~~~~~~~

Symbols of one carrier enter the table in T order, and a new record always
has the latest T. The choice therefore needs no search over times. In the
first stage each carrier takes its oldest symbol with a waiting job, counting
from the next write position, and in it the lowest antenna. In the second
stage one 32-bit comparison picks between the two carriers, with the tie
going to the lower stream. The head may be two cycles stale, but the set of
waiting jobs only shrinks between records, so a stale head that still waits is
still the earliest. The start logic checks the head's current state before it
starts it.

Starts go out only after ``i_job_start_ready`` was seen high with no start on
the port. tba_grid queues one job, so the next start is in its queue long
before the running one ends and the IFFT input has no gap.

Page allocator
~~~~~~~~~~~~~~

The free list is a FIFO of 88 seven-bit page ids in flops, loaded with 0 to 87
at reset. One page per cycle moves from the FIFO into an eight-slot staging
set, so a starting job takes eight pages in one cycle without an 8-way read of
the FIFO. An 88-bit owned map marks pages given to jobs. A free that names a
page not owned is dropped, so neither a double free nor a stray page can enter
the list. tba_cpw frees have priority over the page return after a flush,
which waits a cycle when both come together.

Page tables of started jobs sit in a 32 x 56 register file behind
``tba_ram_2p``. It is written at the start and read at the hand-off or the
page return.

Hand-off and flush
~~~~~~~~~~~~~~~~~~

Each stream has a pointer to its next table position. A head that is done, or
zero with its notice sent, is picked lowest stream first, its page table is
read, and the ``play_t`` is registered. Zero notices go out one per cycle from
a 32-bit priority pick, and the ``grid_late`` and ``late_sym`` events go out
with them. On a flush, waiting jobs owe an abort notice, running jobs wait for
their done, and finished jobs return their pages one per cycle.

Verification
~~~~~~~~~~~~

The unit testbench drives two carriers from a frame model (normal or extended
CP, carrier offset, untransmitted subframes), and models tba_dma (descriptor
answers and grids at the deadline or as soon as the stream's slot is free),
tba_grid with tba_fft (queue of one, done 2,048 + 2,150 cycles after the input
starts) and tba_cpw (two plays ahead per stream, page k freed after
T + 16 (cp_len + 256k + 255)). It checks start order against its own deadline
model, every hand-off, every zero notice and event, the deadlines and page
ownership, and reports the pool's high-water mark.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - both carriers, grids at their deadlines, offset 0, 5,100, 8,000, 11,300 cycles and extended CP
     - no zero or late symbol, high-water mark 88 of 88 pages, latest start T - 9,218 (aligned)
   * - early grids with ready stalls, aligned and offset
     - no zero or late symbol
   * - grid missing or one cycle late, with the next symbol of the stream
     - zero job with ``grid_late``, the next symbol runs normally
   * - carrier 1 descriptors missing, one grid error
     - only carrier 1 zeroed, carrier 0 unaffected
   * - ring abort and flush in mid-traffic
     - no page lost, all 88 free after the flush and at the end

With the page free times above, the pool reaches all 88 pages in every
full-load run, aligned carriers included. Jobs then wait for pages, and the
latest start we measured was T - 9,218, well before the start deadline of
T - 4,384.

Formal proofs
~~~~~~~~~~~~~

SymbiYosys runs three proofs from ``formal/``, all by k-induction and so
unbounded. A base case of depth N checks the first N cycles after reset, and
the induction step covers every later cycle.

.. list-table::
   :header-rows: 1

   * - proof
     - instance
     - properties
     - engine, depth
   * - ``pages``
     - allocator alone, 8 pages, 2 pages per job, free and return inputs
       unconstrained
     - no page given twice, a page pushed only while owned, every page
       exactly once in the free list, the staging set or the owned set, list
       pointers consistent, owned plus free equals the pool
     - smtbmc bitwuzla, 2
   * - ``handoff``, task ``prove``
     - tba_sched with the 32-job table, the real hand-off and page table,
       the deadline-order choice, the allocator and the deadline flags free
     - hand-off order per stream, one grid per stream, no zero notice for a
       started job, nothing lost or handed twice, a finished job with the
       pages of its start
     - smtbmc bitwuzla, 3
   * - ``progress``, task ``prove``
     - tba_sched with the 32-job table, 32-bit output time and the product
       leads (grid 21,504, start 4,384, records up to 65,536 cycles ahead)
     - no job waits past T - START_LEAD, a start is taken by T - START_LEAD,
       stored start deadlines match their symbol time
     - smtbmc bitwuzla, 6
   * - ``progress``, task ``short``
     - as ``prove`` with grid lead 6, start lead 2, records 5 to 10 cycles
       ahead, so the base case reaches jobs at their start deadline
     - the same three
     - smtbmc bitwuzla, 7
   * - ``progress``, task ``cover``
     - as ``short``
     - reached: a start (step 6), a grid-late and a start-late zero job
       (step 7)
     - smtbmc bitwuzla, 12
   * - ``progress``, task ``order``
     - as ``short`` with the deadline-order choice kept, records exactly 10
       cycles ahead and ``TIME_W`` = 8
     - every start has the earliest start time of all waiting jobs, ties to
       the lower stream, and the three progress properties
     - smtbmc bitwuzla, 5

The allocator harness takes a staging set only when it is full, so its
``p_take_ready`` holds by assumption. In tba_sched the start condition
includes ``pages_ready``, and ``a_take_ready`` checks it in simulation.

In the progress proof the hand-off and the page allocator are cut out, and
so is the deadline-order choice except in ``order``. Their outputs become
free inputs, so the proof holds whatever head, hand-off or staging set they
offer, and their own checks are left to the allocator proof and to
simulation. The environment is constrained as follows, and every other input
is free:

- the output time counts up by one each cycle and wraps at 2^32
- a record arrives between START_LEAD + 3 cycles and the look-ahead before
  its start, in any order and in any cycle, so the proof covers more than the
  timer's fixed look-ahead
- a job start is taken in the cycle it is offered, which tba_sched asserts
  in simulation

START_LEAD + 3 is the least record lead for which the two-cycle deadline
pipeline can still zero a job in time. With START_LEAD + 2 the ``short``
task fails at step 5, and a start limit one cycle later than
T - START_LEAD - 2 fails at step 6. We ran both to check that the proof can
fail.

The start order holds only for records in time order, which the timer
guarantees by issuing each record exactly the look-ahead before its start, so
``order`` assumes exactly that. Its induction needs four lemmas, asserted in
the harness: the registered output time, the start time of a pending record,
a waiting symbol's start between START_LEAD and the look-ahead ahead, and
waiting symbols of one carrier with rising start times in table order. To
keep the solver fast this task builds tba_sched with ``TIME_W`` = 8, the
width of the deadline and order comparisons, which is 32 in the product.
With 32 bits the same induction had not finished after five minutes.
Records come one per cycle, so no two symbols share a start time and only
the tie among the antennas of one symbol is exercised. With the carrier
comparison of the choice reversed, the ``order`` induction fails.

The ``handoff`` proof and its assumptions on the neighbouring units are
described in the verification plan. Its properties also run in simulation
through the checker ``tba_sched_handoff_sva``, bound to every tba_sched
instance in the unit and top-level testbenches. Each formal property of the
other two proofs is also written in the RTL as a concurrent assertion (``a_start_in_time``, ``a_taken_in_time``,
``a_deadlines_kept``, ``a_edf_order``, ``a_wait_order``, ``a_take_ready``,
``a_given_once``, ``a_push_owned``, ``a_none_lost``, ``a_list_ok``,
``a_count``), so tb_sched checks them in simulation at full size. The lemmas
on the output time, the pending record and the start window describe the
harness environment and have no simulation form.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - wall time
   * - ``pages``
     - PASS
     - 9 s
   * - ``progress`` tasks ``prove``, ``short``, ``cover``, ``order``
     - PASS, PASS, PASS (3 of 3 reached), PASS
     - 69 s, 81 s, 24 s, 68 s, run side by side
   * - ``make formal``
     - PASS
     - 93 s on the 8-core machine with other jobs running (load 10 to 19)
