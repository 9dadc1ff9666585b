Scheduler (tba_sched)
---------------------

tba_sched turns symbol records into IFFT jobs, starts them in deadline order,
gives each running job eight pool pages and hands every transmitted symbol to
tba_cpw. Its outputs are registered, and the symbol request, the job start
and the play valid are also masked by ``i_flush``. Times are output-time counts
(``i_out_time``) compared modulo 2^32 with ``tba_pkg::time_before``.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_rec_valid``, ``i_rec``
     - in
     - symbol record from tba_timer; records with ``tx`` = 0 create nothing
   * - ``i_flush``, ``i_abort[c]``
     - in
     - relock flush, and the stop of carrier c's running ring by an abort or a cleared enable (``o_ring_stop`` of tba_dma), acted on in every cycle they are high
   * - ``o_busy``
     - out
     - a job, a hand-off, a page return or a request to tba_dma is still pending
   * - ``o_sym_valid``, ``o_sym``, ``i_sym_ready``
     - out/in
     - one ``dma_sym_t`` per transmitted symbol, valid/ready
   * - ``i_desc_res_valid``, ``i_desc_res``
     - in
     - descriptor outcome of symbol (car, seq)
   * - ``i_grid_done_valid``, ``i_grid_done``, ``i_grid_err_valid``, ``i_grid_err``
     - in
     - grid of a job complete in its slot, or failed
   * - ``o_job_zero_valid``, ``o_job_zero``
     - out
     - a job turned zero, so tba_dma drops its beats and frees the slot (no ready)
   * - ``o_job_start_valid``, ``o_job_start``, ``i_job_start_ready``
     - out/in
     - ``ifft_job_t`` of the next job
   * - ``i_job_done_valid``, ``i_job_done``
     - in
     - last IFFT output of the job is in the pool
   * - ``o_play_valid``, ``o_play``, ``i_play_ready``
     - out/in
     - ``play_t`` hand-off to tba_cpw
   * - ``i_page_free_valid``, ``i_page_free``
     - in
     - one page freed by tba_cpw after its last read
   * - ``o_evt``
     - out
     - ``grid_late`` and ``late_sym``, one bit per zeroed job

Jobs and identifiers
~~~~~~~~~~~~~~~~~~~~

- A record with ``tx`` = 1 takes the next table position ``seq`` of its
  carrier, 0 to 3 in turn, and makes four jobs with ``job_id`` = {2a + c, seq}.
  The ``dma_sym_t`` carries the same ``seq``. The positions restart at 0 after
  a flush.
- A position frees when its four jobs have been handed over. A record that
  finds its position still in use is dropped and an assertion fires, which
  cannot happen with records issued LOOKAHEAD before their start.
- ``first_rb`` and ``rb_cnt`` of a start come from the ``desc_res`` with
  ``ok`` = 1; ``n_rb`` and ``fft_shift`` come from the record.

Deadlines
~~~~~~~~~

For a symbol that starts at T:

.. list-table::
   :header-rows: 1

   * - deadline
     - rule at the ports
   * - grid, T - GRID_LEAD
     - a ``grid_done`` in a cycle with ``i_out_time`` at or before the deadline
       is on time; one cycle later is late and the job turns zero with
       ``ZERO_GRID_LATE`` and one ``grid_late`` event
   * - start, T - START_LEAD
     - a start is taken at the latest in the cycle with ``i_out_time`` =
       T - START_LEAD; a job not chosen by then turns zero with
       ``ZERO_START_LATE`` and one ``late_sym`` event
   * - hand-off, T - CPW_READAHEAD
     - every job of a transmitted symbol is handed over by then, provided
       tba_cpw accepts

A ``desc_res`` with ``ok`` = 0 turns the four jobs zero, and a ``grid_err``
turns its job zero. Neither sends ``o_job_zero`` or an event, because tba_dma
made the decision and counts it.

Start order
~~~~~~~~~~~

- Jobs start in strict order of T, ties going to the lower stream. A later job
  never passes a waiting head, even when its own grid is complete.
- The head starts when its grid is complete, its descriptor was ok, eight pages
  are staged and ``i_job_start_ready`` is high. ``o_job_start_valid`` is raised
  only after ready was seen high with no start on the port, and we expect it to
  be taken in that cycle. tba_grid must therefore keep ``i_job_start_ready``
  high until it takes a start, and lower it only because of one.
- Every start taken must later get its ``i_job_done``, flush or not.

Hand-off
~~~~~~~~

- Per stream, hand-offs go in T order. A finished job goes with ``zero`` = 0
  and the eight pages of its start. A zero job goes with ``zero`` = 1 and all
  pages zero, after its ``o_job_zero`` notice where it has one.
- Hand-offs of different streams are served lowest stream first, one every
  three cycles at most. tba_cpw's ``i_play_ready`` must not stay low for the
  offered stream once that stream has fewer than two plays waiting to start.

Pages
~~~~~

- All 88 pages are free after reset. Each start takes eight, and tba_cpw
  returns each page once with ``i_page_free``.
- A page freed that is not held by a job is dropped and asserted as an error,
  so the free list never holds a page twice.

Abort and flush
~~~~~~~~~~~~~~~

- ``i_abort[c]`` turns every job of carrier c that waits for its start into a
  zero job with ``ZERO_ABORT`` and no event. Those jobs are handed over as
  zeros. A job already taken by the IFFT completes and is handed over normally.
- ``i_flush`` drops every job without hand-off and without events. Jobs that
  still waited for their start get ``o_job_zero`` with ``ZERO_ABORT``; a
  pending ``grid_late`` or ``late_sym`` notice is still sent with its event.
  A symbol request, start or play not yet taken is withdrawn in the flush
  cycle itself, and none is offered again until ``o_busy`` falls. Zero
  notices of flushed jobs still go to tba_dma during the drain, because its
  entries of a ring that was not running wait for them. Pages of running,
  finished and withdrawn jobs return to the free list once their
  ``i_job_done`` has come. Records are ignored from ``i_flush`` until
  ``o_busy`` falls.
