Receive block architecture
==========================

The receive block ``tba_rx_top`` turns four 122.88 Msps ADC streams into
frequency-domain uplink symbols in DDR, for the same two carriers and four
antennas as the downlink block. It is a block of its own beside ``tba_top``,
with its own registers, timer, AXI4 write master and interrupt, so the
downlink block and its storage limit do not change. It runs on the same clock
and reset.

.. code-block:: text

                                  +--> tba_prach_occ, tba_prach (PRACH NCO, decimation, capture) --+
                                  |                                                                 v
   4 ADC ports --> tba_adc --> tba_ddc --> tba_rxwin --> rx page pool <--> tba_rxfft --> tba_rxpack --> tba_rxdma ==> AXI4 write
                      ^                      ^   |            ^                              |
   i_frame_pulse --> tba_rx_timer -- records +   +--> tba_rxsched (job queue, allocator) <--+ page frees
   AXI4-Lite --> tba_rx_regs (frame bank, rings, counters, meters, interrupt)

Reuse of the downlink modules
-----------------------------

The receive block instantiates the downlink block's modules wherever they fit
and copies none of them:

=============================  ==============================================================
Downlink module                Use in the receive block
=============================  ==============================================================
``tba_regs_axil``              AXI4-Lite slave of ``tba_rx_regs``
``tba_cnt_bank``               saturating event counters and interrupt status of both register files
``tba_meter``                  power, peak and clip meters of the DAC and ADC ports
``tba_mix_nco``                NCOs of the down-conversion and the half-subcarrier rotation
``tba_duc_hb``                 time-shared half-band kernel of both decimators
``tba_pool``                   receive pool, with two write and two read ports
``tba_sched_pages``            page allocator of ``tba_rxsched``, one page per take
``tba_fft``                    forward FFT through conjugation of its input and output
``tba_grid_pkg``               compression rule of the packer
=============================  ==============================================================

Unit interfaces
---------------

Every port is fixed in ``tba_rx_top`` and every record, job and beat type in
``tba_rx_pkg``. The sample path from the ADC port to the window unit runs at a
fixed rate without flow control. From the window unit on, work moves as jobs
with valid and ready.

=================  ====================  ==================================================
From               To                    What
=================  ====================  ==================================================
tba_rx_timer       tba_adc               ``adc_tick_t`` every cycle: sample slot, frame start, ADC index
tba_adc            tba_ddc               ``adc_beat_t``, four antennas every fourth cycle
tba_ddc            tba_rxwin             ``rx_beat_t``, each stream once every 16 cycles
tba_rx_timer       tba_rxwin             ``rx_rec_t`` per carrier and received symbol, at its start in ADC time
tba_rxwin          tba_rxsched           ``rx_job_t`` per stream and symbol, lost windows included
tba_rxwin          tba_rxsched           window tail flag, no PRACH job starts while high
tba_rxsched        tba_rxwin             one page per take
tba_rxsched        tba_rxfft             ``rx_job_t``, valid and ready
tba_rxfft          tba_rxpack            finished ``rx_job_t`` in start order
tba_rxfft          tba_rxsched           page return, valid and ready
tba_rxpack         tba_rxsched           page free, one per cycle
tba_rxpack         tba_rxdma             ``rx_blk_t`` per antenna block, then its 128-bit beats
tba_rx_timer       tba_prach_occ         ``adc_tick_t``, from which and the frame bank it issues ``prach_rec_t``
tba_prach          tba_rxsched           PRACH ``rx_job_t`` per stream and repetition
=================  ====================  ==================================================

The window unit and the PRACH capture unit take, hold and return their pages
through one shared module, ``tba_rx_pages``: per-stream prefetch of the next
page, the page list of the job being filled, and the return of every page of
a dropped window or capture.

The pool has two ports. Port 0 belongs to the FFT unit, which reads a job's
window, gives back each page that the packer does not read once its samples
are read, and writes the bins the packer sends into the job's first pages in
sending order. Port 1 takes the window
writes (and later the PRACH captures) and the packer's reads. A page is one
macro, and no two ports ever meet on one page in a cycle, because a page is
owned by exactly one stage of the chain at a time.

.. include:: rx_arch/timer.rst

.. include:: rx_arch/dma.rst
