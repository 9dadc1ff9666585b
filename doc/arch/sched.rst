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

SymbiYosys proves the allocator at eight pages and two pages per job (no page
given twice, none freed twice, every page exactly once in the free list, the
staging set or the owned set) by k-induction. Scheduler progress (no job
waits past its start deadline, which is GRID_LEAD - START_LEAD after its grid
deadline) is run on the full job table with a grid lead of 24 cycles, a start
lead of 8 and a 16-page pool. Its base case passed to depth 8; the induction
step and a 48-step bounded run had not finished when this was written, so
progress is not yet proved.
