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
reconfig_small       other carrier runs, with strides that hold and too small (release)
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
                     and that nothing is lost (release)
prach0 to prach4,    every PRACH format on both carriers, bins and detection; format 0
prach, prach_load    in every subframe with all eight streams receiving every symbol
prach_x2             formats 1 and 3 in subframe 9 with a commit that changes the PRACH
                     settings at the next frame start (release)
===================  ==================================================================

The runs marked release take a frame or more (5 to 7 million cycles) and stand
in ``tb_rx_top.release``, which ``make rx-release`` runs.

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
``tb_rxwin``          windows and pages read back through the pool, lost windows, refused
                      symbols, flush, reset
``tb_rxfft``          double-precision FFT, exact cases, back-to-back jobs, PRACH even bins
``tb_rxdma``          reference memory image of every slot with a DDR slave model
``tb_prach``,         double-precision PRACH model per format, occasion list from the
``tb_prach_occ``      rules, skipped occasions, exhaustion, refused repetitions
====================  ======================================================================

Mutants
-------

Rows M32 to M47 of ``dv/mutants/mutants.tsv`` are the receive block's share of
the deliberate one-line faults, and test bug T04 of
``dv/mutants/test_bugs.tsv`` makes one window of one stream start a sample
late, which ``tb_rx_top:smoke`` must catch. ``make mutants`` runs them with the
rest.
