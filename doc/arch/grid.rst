Grid store
----------

``tba_grid`` holds the eight slots in one single-port RAM of 800 words of 220
bits (``tba_ram_sp``, four 256 x 256 macros). Slot s uses words 100 s to
100 s + 99, one word per RB. A compressor on the write side and a bin
sequencer on the read side share the port.

======================  ================================================================
Module                  Role
======================  ================================================================
``tba_grid``            RAM port arbitration, busy
``tba_grid_comp``       beat register, fit mask, RB assembly, rounding and saturation
                        lanes, two-word write FIFO
``tba_grid_rd``         job queue, bin sequencer, written-RB mask, RAM read, RE select,
                        decode shift
``tba_grid_pkg``        slot addressing, and the compression rule that the receive
                        packer shares
======================  ================================================================

Compressor
~~~~~~~~~~

The beat is registered, then one stage compares each of its eight values with
the constant bounds of every exponent: v fits exponent e when
-(256 x 2^e) - 2^(e-1) <= v <= 256 x 2^e - 1 - 2^(e-1), which is the rounding
rule without an adder. The eight-bit fit masks of the three beats are ANDed,
and a priority encoder picks the exponent when beat 2 arrives. The RB (384
bits) then passes through eight lanes, one beat per cycle: a 17-bit add of the
rounding constant, then the arithmetic shift and the saturation to nine bits.
The third lane completes the word, which enters a two-word FIFO toward the RAM.
An RB takes three cycles in the lanes and the next one cannot complete sooner,
so the lanes never stall.

Read side and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer counts bins 0 to 2047. At the first bin of each half it loads
the RB and RE counters (RB N/2 and RE 6 for odd N in the upper half, RB 0 and
RE 0 in the lower half) and then steps them. A read is issued at the first
bin of every RB inside the job's range; an RB outside the range is flagged
zero and not read. The word is registered after the macro (P2), the RE is
selected (P3), and the mantissas are shifted into s2.13 in the output
register. A queued job loads in the cycle of the running job's bin 2047, so
the next bin 0 follows with no gap.

The queue is not cleared at a relock. A job that waits behind the running one
still loads and runs, so the IFFT reports its done and ``tba_sched`` gets the
job's pages back. Dropping it would leave the scheduler waiting for a done
that never comes, and the flush would not end. The cost is at most one more
job (2,048 cycles) in the flush.

The first RB a job reads is RB N/2 at bin 1, two cycles after the load, and
a beat needs seven cycles to reach the RAM. When that RB is the last one
written (a range ending at the RB across DC for odd N) and the job follows
its last beat at once, the read would overtake the write. The compressor
therefore reports which slots still have a beat or word ahead of its FIFO,
and a job of such a slot does not load until they are gone. A word already
in the FIFO is written in the cycle of the load or the one after it, since
neither has a read, so it does not hold the load. This costs at most six
cycles of start latency, and only to a job taken right behind its grid.

Reads always win the RAM port. They come at most once every six cycles (an
RB with only six bins occurs at the split of an odd N, and at the end of a
job), and the compressor delivers at most one word every three cycles, so a
waiting word is written within one cycle and the FIFO never holds more than
one word. ``o_wready`` is the registered "FIFO not full" and stays high in
practice. An assertion checks that reads never come in consecutive cycles and
that the FIFO never overflows.

Written-RB mask
~~~~~~~~~~~~~~~

The store also takes a written mask of 100 bits per stream
(``i_rb_written``). The reader latches the mask of the job's stream at the
job's load, so a mask that changes while the job runs has no effect on it.
An RB whose bit is clear is flagged zero like an RB outside the job's range,
and all its bins read as zero. Its RAM read is still issued, so the port sees
the same reads with or without a mask and the arbitration above is
unchanged. The latched mask is 128 bits wide, one bit for every value of the
7-bit RB index, and the bits above RB 99 are forced to ones, so that only
the range check decides there. The written bit is selected from the same
registers as the RB counter, beside ``rb_cur`` rather than from it, which
keeps its multiplexer off the path into the RAM address.

The DMA build ties the mask to ones, because every RB of a DMA slot is
written before its job starts. The fronthaul build drives it from
``tba_fh_sym``, which keeps a slot's mask unchanged from its grid done to the
slot's free.

Storage
~~~~~~~

The RAM holds 176,000 bits (800 x 220) in macros of 262,144 bits. The flops
are the compressor's beat, RB and lane registers and its word FIFO (about
1,700) and the reader's job, word and pipeline registers (about 500) with the
100 bits of the latched mask, as counted from the RTL.

Verification
~~~~~~~~~~~~

The testbench (``dv/unit/grid``) computes the expected decoded value of
every value with its own model of the compression rule, and the expected bin
from its own model of the mapping (bin to subcarrier, subcarrier to RB and
RE). It writes all 100 RBs of a slot, with random RBs of every exponent, full
scale values and the directed values 32,703, 32,704, 32,767, -32,768,
-32,767, 32,640, 0, 1 and -1, then runs jobs with N cycling through 6, 15, 25,
50, 75 and 100 and a random first RB and RB count. Writing of the next round
overlaps with the reading of the other slots, so writes run at full rate
while jobs read. The testbench checks every bin bit for bit, the sop, the job
record, back-to-back jobs without a gap, the start latency, the slot pulses,
and ready low under reset, in the first reset cycle too. The bin 0 cycle is
checked exactly against the latest of a + 6, b + 12 and the previous bin 2047.
The flush tests queue a second job behind the running one, taken either
early or within the last 16 bins of the first, as at a relock, and check
that both jobs give all their bins and slot pulses and that the unit is idle
within 2 x 2048 + 32 cycles of the second start. The dc_last test writes ranges ending at RB N/2 (N of 75, 15, 25,
50, 99 and 6), with the last RB written last and the job offered in the
cycle after its last beat, either on an idle reader or within 15 cycles of
the previous job's end. All runs of ``tb_grid.tests`` pass in both simulators.
The testbench ties the written mask to ones, as the DMA build does. RBs read
as zero for a clear bit are checked in the fronthaul build's top-level runs
(``tb_fh_top:sched_only`` sends only part of every symbol), whose model
expects zeros wherever no PRB was written.
