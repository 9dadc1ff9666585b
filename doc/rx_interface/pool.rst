Receive pool, windows and job queue
-----------------------------------

Every uplink window and PRACH capture lives in pages of the receive pool from
the moment its first sample is written until the packer has read its last
wanted bin. The pool is an instance of the downlink pool ``tba_pool`` with
RX_N_PAGE pages of 256 x 32 bits, one single-port macro per page, and two
ports (RX_POOL_PORT_FFT and RX_POOL_PORT_WIN). ``tba_rxwin`` writes each
window into pages it takes from ``tba_rxsched``, and ``tba_rxsched`` queues
the finished windows for the FFT and owns the page allocator, an instance of
the downlink allocator ``tba_sched_pages`` with one page per take.

A page is owned by one stage at a time, in this order:

1. taken by the window unit (or the PRACH unit), which writes it through
   RX_POOL_PORT_WIN,
2. queued in a job in ``tba_rxsched``,
3. in the job that ``tba_rxfft`` runs, read and written through
   RX_POOL_PORT_FFT,
4. in the finished job that ``tba_rxpack`` reads through RX_POOL_PORT_WIN,
   until the packer frees it.

The FFT unit writes only the bins that the packer sends, at positions 0
upwards of the job's first pages (see the forward FFT). Every other page of
the job goes back to the allocator from stage 3 once its samples are read,
and only the pages that hold bins reach stage 4. A symbol job lists the
pages of its first parts last (see the window unit), so the pages that go
back are those of the parts the FFT reads first. A window that is dropped and
every page held at a flush go back to the allocator from the stage that holds
them. Because no two stages own one page,
no two ports meet on a page in a cycle.

Pool (tba_pool)
~~~~~~~~~~~~~~~

The pool has the parameters N_PAGES (default N_PAGE, 88) and N_PORTS (default
1). Each port has a write channel (``i_wr_en``, ``i_wr_page``, ``i_wr_addr``,
``i_wr_data``) and a read channel (``i_rd_en``, ``i_rd_page``, ``i_rd_addr``,
``o_rd_valid``, ``o_rd_data``), each a packed array of N_PORTS entries.
Read data of every port comes POOL_RD_LAT = 4 cycles after its request: one
register stage in front of the macros, the macro, and the read multiplexer
split over two stages, as in the downlink block. A write is seen by every
read requested in a later cycle. At most one access (read or write, of any
port) may name a page in a cycle, and the pool asserts it. The downlink
instance keeps one port and 88 pages and is unchanged.

Window unit (tba_rxwin)
~~~~~~~~~~~~~~~~~~~~~~~

==================  ====  ===========  ===========================================================
Port                Dir   Type         Meaning
==================  ====  ===========  ===========================================================
``i_flush``         in    1            flush of a relock, a level
``i_beat``          in    rx_beat_t    one stream sample from the down-converter
``i_rec_valid``     in    1            an uplink symbol record in ``i_rec``
``i_rec``           in    rx_rec_t     carrier, tag, CP type, window start and frame settings
``i_sym_room``      in    5            free entries of the symbol job queue, ``o_sym_room``
``o_take``          out   1            the unit takes ``i_page``, only while ``i_page_ready``
``i_page_ready``    in    1            a page is offered in ``i_page``
``i_page``          in    7            the offered page
``o_ret_valid``     out   1            a page goes back in ``o_ret_page``, held until taken
``o_ret_page``      out   7            the returned page
``i_ret_ready``     in    1            the scheduler takes the return
``o_pool_we``       out   1            window write to pool port RX_POOL_PORT_WIN, no back-pressure
``o_pool_page``     out   7            page of the write
``o_pool_addr``     out   8            word of the write
``o_pool_wdata``    out   cplx16_t     the sample
``o_job_valid``     out   1            a finished window, one per cycle at most
``o_job``           out   rx_job_t     its job
``o_sym_tail``      out   1            a window is in its last RX_PRACH_HOLD = 264 samples
``o_busy``          out   1            a window is open, or a page is held or owed
``o_evt``           out   rx_evt_t     ``overrun`` only
==================  ====  ===========  ===========================================================

Every output except ``o_take`` is a register. ``o_take`` is ``i_page_ready``
gated by the unit's registered page request.

Each stream keeps a Ts index. A beat with ``sof`` and ``aligned`` has index
0, and each later beat of the stream has the next index. The index is valid
from such a beat until a beat of the stream with ``aligned`` low or a flush.
Windows open only on valid indices.

Records are taken into a queue of two per carrier and stay there until the
window has finished on all four streams of the carrier. The oldest record
that a stream has not yet served opens that stream's window at the beat
whose index equals ``win_start``. The window then takes 2048 consecutive
samples of the stream, and sample k goes to the page of part k / 256, word
``k mod 256``. A stream has at most one window open. A carrier may have at
most two records that have not finished on all four streams, and a third
one is dropped and asserted. The timer issues each record at its symbol's
start, cp - FFT_ADV samples before the window, so no more than two are ever
waiting.

A window of 2048 samples has eight parts of 256 samples, one page each. A
stream asks for the page of its next part 16 samples before the part starts,
and for part 0 from the first beat that is 1 to 16 samples before
``win_start``. The unit serves the streams that ask in round-robin order, one
take per offered page. A record must therefore reach the unit at least 17
samples before its window starts, which the timer's record at the symbol
start gives with at least cp - 127 = 17 samples plus the down-converter's
delay. A stream thus holds the pages of its started parts and at most one
more, and never a page for a window whose part is further than 16 samples
away.

Every record is admitted or refused once for all four streams of its
carrier, when the first of them asks for the page of part 0 (16 samples
before ``win_start``). The record is admitted if ``i_sym_room`` less the
entries promised to admitted records is at least four. Each admitted record
promises four entries, and each job it pushes gives one back in the cycle
after the push, when ``i_sym_room`` already counts the job. A refused record
takes no page and gives no job. Each of its streams passes its window start
without writing, and ``o_evt.overrun`` is high for one cycle there, so the
record counts four overruns. A stream whose window start comes before its
record was decided treats the record as refused, and an assertion flags it.

When a part starts and its stream has no page, the window is dropped. Its
pages go back through ``o_ret_*``, one per cycle, ``o_evt.overrun`` is high
for one cycle, and the stream writes nothing more of this window. At the
window's end the unit still pushes its job, with ``lost`` = 1 and every page
field zero, so every admitted record gives exactly one job per stream. A page
that arrives in the very cycle a part starts is used at once.

Timing: a beat in ``i_beat`` in cycle t is written to the pool by
``o_pool_we`` in cycle t + 2, and the beat of sample 2047 pushes the job in
cycle t + 2 as well. Jobs leave in the order their windows finish. A job
carries ``prach`` = 0, ``sat`` = 0, the stream, the record's tag (``sfn``,
``subframe``, ``symbol``), ``cp_ext``, ``n_rb``, ``comp``, ``fft_shift`` and
``last_of_sf``, and its eight pages. The list starts with the pages of the
last K parts and goes on with parts 0 to 7 - K, so part j is in entry
(j + K) mod 8, where K = (12N + 255) / 256 is the number of pages that the
FFT keeps for the packed bins (five at 100 RBs). The FFT writes the bins
into the first K entries and reads the other parts first, so it can return
their pages early. The shift is a three-level multiplexer on the list, with
K computed when the record is taken.

Flush: from the cycle after ``i_flush`` rises, every open window is closed
without a job, every page it holds and every page taken ahead go back through
``o_ret_*``, the records and their promises are dropped and every index is
invalid. A beat in
the cycle of the rise is ignored, and a window whose last sample came in the
cycle before still pushes its job, which the scheduler then drops.
``o_busy`` stays high until the last page has been taken back. From the cycle
after the rise the unit takes no page and opens no window, and after
``i_flush`` falls it does so only once a stream has seen a new frame start.

The unit returns a page slot before it reuses it. A slot owing its return
when its stream needs it again counts as no page and drops the window. With
returns taken at one per cycle this needs a return to wait more than 4,096
cycles, so it never happens in service.

Scheduler (tba_rxsched)
~~~~~~~~~~~~~~~~~~~~~~~

=========================  ====  ===========  ===================================================
Port                       Dir   Type         Meaning
=========================  ====  ===========  ===================================================
``i_flush``                in    1            flush of a relock, a level
``i_sym_job_valid``        in    1            a finished window in ``i_sym_job``, no back-pressure
``i_prach_job_valid``      in    1            a finished PRACH capture in ``i_prach_job``
``i_sym_tail``             in    1            a window is in its tail, ``o_sym_tail``
``o_job_valid``            out   1            a job is offered to the FFT in ``o_job``
``i_job_ready``            in    1            the FFT takes the job
``i_win_take``             in    1            the window unit takes ``o_page``
``i_prach_take``           in    1            the PRACH unit takes ``o_page``
``o_page_ready``           out   1            a page is offered in ``o_page``
``i_fft_ret_*``            in    1, 7         page return of the FFT unit, valid and page
``o_fft_ret_ready``        out   1            the return is taken
``i_win_ret_*``            in    1, 7         page return of the window unit, valid and page
``o_win_ret_ready``        out   1            the return is taken
``i_prach_ret_*``          in    1, 7         page return of the PRACH unit
``o_prach_ret_ready``      out   1            the return is taken
``i_free_valid``           in    1            the packer frees ``i_free_page``, no back-pressure
``o_sym_room``             out   5            free entries of the symbol queue
``o_prach_room``           out   5            free entries of the PRACH queue
``o_free_cnt``             out   8            free pages, the offered page included
``o_free_min``             out   8            fewest free pages since reset
``o_busy``                 out   1            a job is queued
=========================  ====  ===========  ===================================================

``o_job``, ``o_job_valid``, ``o_page``, ``o_page_ready``, the counts, the
free entries and ``o_busy`` are registers. The return readies depend on the return valids and
on ``i_free_valid`` in the same cycle.

Symbol jobs wait in a queue of RX_SYM_QUEUE = 16 and PRACH jobs in a queue of
RX_PRACH_QUEUE = 16, both register files. One output register offers the
next job to the FFT with valid and ready. Symbol jobs go out in the order
they were pushed. A PRACH job goes out only when no symbol job is queued,
counting one pushed in the cycle before, and not while ``i_sym_tail`` is
high, except in a flush drain. A stream's tail runs from window sample
2048 - RX_PRACH_HOLD to its last sample, and ``o_sym_tail`` is high from
the third cycle after the first beat of a tail. A PRACH job that went out
just before, and one waiting behind it in the output register, have both
fed the FFT's input within 4,100 cycles of that beat, more than 100 cycles
before the FFT takes the first symbol job of the burst (4,213 cycles after
it). So no PRACH job runs in front of a burst
of symbol windows that end together (see the pool size). An offered job stays in
``o_job`` unchanged until the FFT takes it, also when a symbol job arrives
behind an offered PRACH job. A job pushed in cycle t is offered in cycle
t + 3 at the earliest.

The allocator keeps the free pages in a list and one page staged for the
next take. ``o_page_ready`` is high while a page is staged. A take empties
the stage, and the next page is staged two cycles later, so pages go out at
most every second cycle. The window unit and the PRACH unit take with
``i_win_take`` and ``i_prach_take`` while ``o_page_ready`` is high. Only one
take is served per cycle, the window unit's. A PRACH take in the same cycle
is not served, and the scheduler asserts that it never happens. The PRACH
unit's page ready is therefore ``o_page_ready`` and not ``i_win_take``, so
that it never takes in a cycle in which the window unit takes. A free or
return of a page that is not given out is dropped and asserted.

Frees of the packer go straight to the allocator. Returns of the FFT unit,
the window unit, the PRACH unit and the scheduler's own flush drain share the
allocator's second input, one per cycle, in that priority, each with valid
and ready and held until taken. A free in the same cycle holds every return
back. The bounds are:

- An FFT return waits at most one cycle, because packer frees are at least
  four cycles apart. The FFT unit holds one return, and its next comes 256
  cycles later at the earliest, so it never has to stop.
- FFT returns cost the window unit at most one cycle in 256, far inside the
  4,096 cycles after which a slot owing its return would drop a window.
- The PRACH unit and the drain wait for the window unit, as before.

Flush: from the cycle after ``i_flush`` rises, ``o_job_valid`` is low, the
offered job and every queued job are dropped one after the other, and the
pages of each (none for a lost job, four for a PRACH job, eight for a symbol
job) go back one per cycle. The drain also takes jobs pushed during the
flush. A job that the FFT took before is not touched. ``o_busy`` falls once
nothing is queued.

``o_free_cnt`` and ``o_free_min`` come one cycle after the allocator's
count. ``o_free_min`` starts at RX_N_PAGE at reset and follows every new
low, so RX_N_PAGE - ``o_free_min`` is the high-water mark of the pool.

``o_sym_room`` and ``o_prach_room`` are RX_SYM_QUEUE and RX_PRACH_QUEUE
less the jobs in each queue at the start of the cycle before, so a push shows
two cycles later and a job in the output register does not count. A lost job
takes an entry like any other. A long stop of the write channel backs the
FFT's completions up until the FFT takes no job, and the pool runs dry. A
window that opened without pages still pushes its lost job, so a queue that
took every record would overflow after a long enough stop, eight jobs a
symbol. No depth covers a stop of any length, so the window unit and the
PRACH unit admit a record or a repetition only when its four jobs are sure to
find room (see the window unit and the PRACH capture). Each unit is the only
one to push into its queue, and it counts the entries it has promised. A
record is admitted only if the free entries less the promised ones leave
four, and a promise is given back only once the free entries count the
pushed job, so the queued and promised jobs together never exceed the depth.
The queue therefore cannot overflow, whatever the write channel does, and
the units assert that the promised entries never exceed the free ones.

In service no symbol record is refused. Eight symbol jobs finish together at most,
and the windows of one stream finish at least 2,081 samples (33,296 cycles)
apart: a window is 2,048 samples, and the gap to the next one is the next CP
less any rise of FFT_ADV at a frame start, at least 160 - 127 = 33 samples.
The FFT takes a job every 2,048 cycles, so eight symbol jobs and one PRACH
job in front of them have gone in 18,437 cycles, well before the next eight
arrive. A packer that needs up to 1,200 + 983 cycles per job, back-pressure
included, falls behind by at most 135 cycles a job, which the FFT's retire
queue of four jobs absorbs over a burst. When the next records are decided,
17 samples or more after the last windows ended, at most seven jobs wait
behind the output register, which leaves nine free entries for the eight
that both carriers promise.

PRACH jobs come four per carrier and repetition, and the next occasion of a
carrier finishes at least a repetition (24,576 Ts, 393,216 cycles) later.
Repetition 1 of formats 2 and 3 is decided eight capture samples before it
starts, while the jobs of repetition 0 are still promised. Both repetitions
of both carriers then hold 16 entries, which is why the PRACH queue has 16:
with 8 entries repetition 1 was refused whenever the other carrier's
repetition held its four, for example with formats 2 or 3 on both carriers
in one subframe.

Page checks
~~~~~~~~~~~

Assertions in the RTL check every rule that keeps a page in one place:

- ``tba_sched_pages``: every page is exactly once in the free list, the
  staged page or the set given out, a take needs a staged page, and a page
  goes back to the list only while it is given out.
- ``tba_rxsched``: no take without a ready page, one take per cycle, the
  pages of a pushed job are given out, distinct and in no other queued job,
  a unit never frees or returns a page of a queued job (the FFT unit
  included), a PRACH job goes out only behind symbol jobs and never in a
  window's tail outside a flush, and offered jobs and returns (the FFT
  unit's included) hold until taken.
- ``tba_rxfft``: a return names a page of the job being read at or above its
  kept pages, is made once, after the page's last read, and never while the
  previous one waits. No write names a returned page or a page the packer
  does not read.
- ``tba_rxpack``: reads name the job's kept pages only, each is freed once,
  and all are freed before the next job is taken.
- ``tba_rxsched_fifo``: no push into a full queue, no pop of an empty one,
  and the head holds until it is popped.
- ``tba_rxwin``: every page the unit holds sits in one place only (a part, a
  page taken ahead, a slot owing its return, or the return register), a part
  never reuses a slot that still holds or owes a page, takes only with a
  ready page, and records and beats keep their input rules. The promised
  entries never exceed ``i_sym_room``, every push gives back a promise, and
  no window starts before its record was decided. ``tba_prach_cap`` checks
  the same for its repetitions against ``i_prach_room``.
- ``tba_pool``: one access per page and cycle, and pages within the pool.

The checker ``dv/rxtop/tba_rx_pool_sva.sv`` follows each page through the
stages above from the pool's ports and the job and page handshakes. It
flags a page taken twice, freed or returned from the wrong stage, and any
pool access that is not its stage's: window and capture writes need a page
being filled, FFT reads and writes a page of the job in the FFT, and packer
reads a page of a finished job. When the FFT takes a job, the checker marks
the pages past the kept ones, (12N + 255) / 256 for a symbol job and one or
four for a PRACH job, which it computes itself. Only a marked page may go
back from the FFT, the FFT may not write a marked page, and at the hand-over
to the packer the kept pages move on while a marked page still in the FFT
is an error. An access in the cycle its page leaves the
stage is allowed, because the allocator cannot give the page out again
before the access has reached the macro.

Pool size
~~~~~~~~~

The pool must hold every page in the worst case, because a window that finds
no page is lost. We count pages in cycles after the end of the worst
symbol, for these timings:

- Both carriers aligned with the same CP, so the windows of all eight
  streams end within one 16-cycle period. Their jobs hold 64 pages.
- Each job is taken by the FFT 5 cycles after its window's last sample, and
  the next every 2,048 cycles, so job s reads from r = 6 + 2,048 s. A PRACH
  job that started just before may hold the FFT's input for up to 2,048
  cycles more.
- ``tba_rxfft`` returns the page of part p of a symbol job that it does not
  keep at r + 256 p + 256. A job of 100 RBs keeps five pages and returns
  those of parts 0, 1 and 2 at r + 256, r + 512 and r + 768. A PRACH job of
  format 0 to 3 keeps its four pages (839 bins), and one of format 4 keeps
  one and returns the others after their reads. The job is done at
  r + 4,153.
- ``tba_rxpack`` takes a done job in the next cycle, reads one bin per cycle
  in position order and frees each page after its last bin: after 256, 512,
  768, 1,024 and 1,200 bins at 100 RBs, and after 256, 512, 768 and 839 bins
  for PRACH. The write channel may stop the packer for up to 2 us, 983
  cycles, in each job, which we place at the start of the job.
- The next windows start g samples after the last ones end: g is the CP of
  the next symbol (144, 160 or 512), or 33 after FFT_ADV rose by 127 at a
  frame start. Each stream takes the page of part j at cycle
  16 (g + 256 j - 16), and the eight takes of a part follow every second
  cycle.
- PRACH formats 2 and 3 on all eight streams: the eight first-repetition
  jobs (32 pages) are pushed just after the symbol jobs and wait behind all
  of them, while the second repetitions hold their first page (8 pages). A
  capture needs its second page 256 samples of 1.28 Msps, 98,304 cycles,
  after its start, long after the peak.

With g = 33 and the packer stopped for 983 cycles in each job the count runs
as follows:

==========  ============================================  =====
Cycle       Event                                         Pages
==========  ============================================  =====
0           64 symbol pages, 32 PRACH pages, 8 pages of    104
            the second repetitions
262         part 0 of the next windows, a page a stream,  111
to 286      and part 0 of symbol job 0 returned
518, 774    parts 1 and 2 of symbol job 0 returned        109
2,310       parts 0, 1 and 2 of symbol job 1 returned     106
to 2,822
4,358       part 0 of symbol job 2 returned               105
4,368       part 1 of the next windows                     113
to 4,382
4,614       parts 1 and 2 of job 2 returned, frees of      105
to 6,406    job 0
8,464       part 2 of the next windows                     106
==========  ============================================  =====

The table counts the first pages of the second repetitions from cycle 0.
In ``tb_rx_top:pool_worst`` they are taken 1,965 to 2,203 cycles after the
windows end, because a capture sample leaves the decimator only once its
stream is 211 Ts past it, so they are in by the peak either way. A write
stop cannot hold the packer from the very start of a job, because the write
buffer and the packer's FIFO take its first 96 beats, but the packer plays
no part in the peak.

At cycle 4,382 job 0 and job 1 hold five pages each, job 2 seven (it has
read part 0 and returned its page 10 cycles before the first part 1 take),
and jobs 3 to 7 hold all eight. The first free comes at
6 + 4,153 + 1 + 983 + 256 = 5,399 cycles, so the packer plays no part in the
peak: without the write stop its first free comes at 4,416, still after the
part 1 takes. Later parts meet an FFT that returns three pages and a packer
that frees five every 2,048 cycles or so, so the count never comes back to
113.

The other cases follow from the same count. The peaks, the same with the
packer stopped for 983 cycles in each job and without:

=====  ============  ===================  ==========================  ===================================
g      Symbols only  Symbols, a PRACH     Symbols and eight PRACH     A PRACH job in front, seven
                     job in front         jobs behind                 behind
=====  ============  ===================  ==========================  ===================================
33     73            80                   113                         116
144    69            76                   109                         112
160    68            75                   108                         111
512    64            68                   104                         104
=====  ============  ===================  ==========================  ===================================

The command ``python3 scripts/rx_pool_need.py`` repeats the count and prints
every cell with the cycle of its peak.

The second and last columns need a PRACH job to run in front of the symbol
jobs, for the last one with one stream's PRACH capture ending just before
the symbol windows while the FFT is idle and the other seven just after.
That PRACH job delays every symbol job by 2,048 cycles, so at cycle 4,368
job 0 has returned its three pages and job 1 only one. FFT_ADV moves the
windows by up to 127 samples against the PRACH capture, so without an order
rule this alignment can be reached whenever the case of the fourth column
can. The scheduler therefore starts no PRACH job in a window's tail (see the
scheduler), and with aligned carriers no PRACH job runs in front of the
symbol jobs. The second and last columns are then out of reach.

The worst case needs **113 pages**, at g = 33 with PRACH formats 2 or 3, and
RX_N_PAGE is 113, so the margin there is 0 pages. Every other row leaves
pages: g = 144 leaves 4, g = 160 leaves 5, g = 512 leaves 9, and symbol
traffic alone needs 73 and leaves 40. Before the FFT returns the count
reached 120 at cycle 4,368. With the pages in part order the returns come
at the end of the job and the need is 114. Without the tail rule the last
column would set it at 116.

The zero margin rests on one timing: part 0 of symbol job 2 goes back at
r + 256 = 4,358, 10 cycles before the first part 1 take at 16 (33 + 240) =
4,368. Both follow the end of the same window (job 0 and the first part 1
take belong to the stream whose window ends first, and the FFT takes jobs
back to back), so the 10 cycles hold whatever the sample values and the
write channel do. A change of the FFT's intake latency or of the window
unit's page lead by 10 cycles or more would need a 114th page.

The storage report (``make synth``) puts the receive block at 1,097,166 bits
on the release 1.1 RTL with 113 pages, within the budget of 1,100,000 bits.
A 114th page (about 1,105,360 bits) would not fit. The report lists the storage of each unit:

==============  ==========  ==============  ==============================
Unit            Macro bits  Flip-flop bits  Largest stores
==============  ==========  ==============  ==============================
u_pool          925,696     1,176           113 pages of 256 x 32
u_fft           68,544      11,412          FFT delay lines, 4 RAMs x 72
u_prach         0           46,853          history, 24 files of 35 x 40
u_ddc           0           15,606
u_dma           0           10,564          write buffer, 2 x 32 x 128
u_pack          0           7,023           write FIFO, 2 x 16 x 129
u_sched         0           4,494           job queues, 2 x 16 x 101
u_adc           0           1,821
u_regs          0           1,772
u_win           0           1,498
u_timer         0           532
u_prach_occ     0           175
total           994,240     102,926
==============  ==========  ==============  ==============================

We weighed these measures beside the returns, the list order and the tail
rule:

- Keeping the parts in order and writing the bins into the job's last pages
  gives the same returns, but the packer would then start at a page that
  depends on N. Shifting the list once in the window unit keeps both the FFT
  and the packer on the first K pages.
- A shorter page lead in ``tba_rx_pages`` does not help: at g = 33 the part
  1 takes would move from 4,368 to 4,608 with a lead of one sample, and
  part 1 of job 2 goes back at 4,614. The PRACH unit's lead of eight
  samples does not matter, because the second repetitions write their first
  page at the peak.
- Putting PRACH jobs in front of symbol jobs raises every case, because the
  symbol jobs then return their pages later.
- Storage from other receive units: the 113th page needs none of it. A
  margin of one page (114 pages) would need 5,394 bits from the units
  above. Stores that are larger than they need be without a change of
  behaviour add up to about 2,600 bits (a PRACH history of 34 words instead
  of 35, one read register per history bank instead of one per file, and
  job queue entries that hold only the fields a PRACH job uses), so a
  114th page would need a larger change, for example a transposed PRACH
  decimation filter, which would hold about 23,000 bits fewer flip-flops
  at the cost of two more multipliers. We have not made it and keep 113.

Top-level test
^^^^^^^^^^^^^^

The top-level test ``tb_rx_top:pool_high`` runs FDD with both carriers
aligned at one FFT_ADV, normal CP, full load at 100 RBs, write latency up to
2 us and no PRACH occasion. Every symbol with a CP of 144 reaches its peak
when part 0 of the next windows is taken (g = 144, cycles 2,048 to 2,062):
the 64 pages less the three that job 0 has returned by cycle 774, plus the
eight part 0 pages, so 69. Job 1 returns its first page at 2,310, after the
takes. With a CP of 160 job 1's first return falls between the takes and the
peak is 68 or 69. Part 1 comes after jobs 0 to 2 have returned nine pages
and the packer has freed at least three pages of job 0, so it stays at 68 or
below. The test must therefore report a high-water mark of exactly 69
pages, a POOL_STATUS fewest-free value of 44 with 113 pages, and it fails
below or above. With PRACH formats 2 and 3 the bound is the worst case
above, 113.

Verification
~~~~~~~~~~~~

The unit testbench ``dv/unit/rxwin/tb_rxwin.sv`` runs the window unit, the
scheduler and a two-port pool of RX_N_PAGE pages together, with the page
checker. It drives the eight streams in a random fixed order within each
16-cycle period, every sample with a value of its own, and issues a record
per carrier and symbol from the symbol timing above, either at the symbol
start or one symbol ahead. A testbench frame is one or two subframes. The
window unit's tail flag reaches the scheduler, except that ``prach_path``
lifts it in even symbols, where the testbench starts a PRACH capture pair
700 samples before a window's end to make a PRACH job meet a symbol push.
That test counts the cycles in which a PRACH job is held in a tail and fails
if there are none. In symbols 5 and 11 it also starts no random capture in
the last 600 samples of stream 0's window and asks for a capture 280 samples
before its end. That capture's job reaches the scheduler about 150 samples
into the tail, with no job ahead of it and the FFT idle, so the tail rule
alone holds it. The test fails if no PRACH job is pushed in a tail in that
state. Every run fails if a PRACH job is loaded while a window
is in its tail, taken from the testbench's own window timing from the third
cycle after the tail's first beat to the window's last beat. Flushes and
tails in which ``prach_path`` lifts the flag are left out. ``prach_tail``
asks for a capture every 2,500 to 3,500 cycles and never lifts the flag, so
PRACH jobs wait in every tail. An FFT
model takes one job at a time and reads its samples through the FFT port,
checking every sample against the record's window start, and returns every
page past the job's (12N + 255) / 256 kept pages (one or four for PRACH)
through the scheduler's FFT return after its last read. It then writes the
inverted samples of positions 0 to the job's bin count back through the
same port while it reads the next job. A packer model reads those positions
through the window port, checks them and frees each page after its last
read. A PRACH model takes four pages when the window unit
does not take, writes a capture when the window unit does not write, and
either pushes a PRACH job or returns the pages.

The testbench decides every record by the rule above from its own count of
queued and promised symbol jobs (jobs counted at their window's end and when
the FFT takes them, and the output register's job seen on ``o_job``). A push
moves an entry from promised to queued and leaves the sum alone, so the
testbench fails a run only where a take, or a push into an empty output
register, comes so near a decision that the count could be off by one and
change it. Every test checks that each admitted record gives one job per
stream in window-finish order, with the record's fields, that a refused
record gives none and holds no page at its window start, that the overrun
events are the lost jobs plus four per refused record, that ``o_sym_room``
is the depth less the modelled queue whenever no push or take is near, that
every sample of every job is right on both ports, that every page of the
pool is free at the end, and that no window is lost or refused except where
frees are held or the FFT stops.

===============  =============================================================  ==================
Test             Case                                                           High-water (pages)
===============  =============================================================  ==================
adv0             normal CP, FFT_ADV 0 on both carriers                          69
adv127           FFT_ADV 127, records 17 samples ahead, FFT stalls              69
extended_cp      extended CP, FFT_ADV 64 and 5, records a symbol ahead          64
two_carriers     CP types differ per carrier and subframe, FFT_ADV 0 and 127    64 to 65
adv_change       FFT_ADV rising and falling by 127 at frame starts              65
prach_path       PRACH jobs and returns beside the windows, PRACH jobs meeting  76 to 77
                 symbol pushes in the cycle the FFT port frees, PRACH jobs
                 held by the tail rule alone
prach_tail       a PRACH capture every 2,500 to 3,500 cycles, PRACH jobs        77 to 78
                 waiting in every window's tail
exhaust          frees held for four symbols: lost jobs with no pages, one      113
                 overrun per lost job, PRACH returns, none lost in the last
                 frame
flush            flush with open windows, pages taken ahead, seven queued jobs  99
                 and a job in the FFT, then a flush with the FFT ready and
                 idle, then a new lock; a PRACH return meets the window
                 returns
reset            reset in mid-traffic, a frame start and a record in the first  65
                 cycle after it, then a full frame
stall            the FFT takes nothing for five symbols, then five jobs, then   113
                 all: whole records refused with four overruns each, one
                 carrier admitted beside the other's promise and the other
                 refused, lost windows as the pool runs dry, no refusal or
                 loss in the last frame. The FFT takes no job near a decision
race             as stall, but carrier 1's windows start one sample after the   113
                 CP (outside the timer's range) and stream 7 comes last in the
                 period, so carrier 0 decides in the cycle after carrier 1's
                 last push. The FFT is let take jobs until six are held, so
                 one such decision is one entry short and must refuse
===============  =============================================================  ==================

The high-water marks are those of the listed seeds in both simulators. They
come from the testbench's own FFT and packer models, which hold each job's
pages longer than the sizing above assumes, so they are not the figures of
the top level.
