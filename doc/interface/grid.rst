Grid store (tba_grid)
---------------------

``tba_grid`` keeps one grid slot per stream. It compresses the grid beats
from ``tba_dma`` into one 220-bit word per RB, and on a job start it decodes
the slot into the 2048 IFFT bins of the job, one bin per cycle.

Ports
~~~~~

=========================  ====  =====  ==========================================================
Port                       Dir   Width  Meaning
=========================  ====  =====  ==========================================================
``i_wvalid``               in    1      grid beat offered
``i_wbeat``                in    --     ``grid_beat_t``: slot, RB (0 to 99), beat (0 to 2), data
``o_wready``               out   1      beat taken when high together with valid
``i_job_start_valid``      in    1      ``ifft_job_t`` offered
``i_job_start``            in    --     job: id (slot = stream), n_rb N, first_rb, rb_cnt, ...
``o_job_start_ready``      out   1      job taken when high together with valid
``o_bin_valid``            out   1      bin presented
``o_bin``                  out   32     ``cplx16_t`` s2.13
``o_bin_sop``              out   1      bin 0 of a job
``o_bin_job``              out   --     ``ifft_job_t`` of the job, held for all its bins
``o_slot_free``            out   8      one-cycle pulse: the slot has been read
``o_busy``                 out   1      a beat or a job is inside the unit
=========================  ====  =====  ==========================================================

Writing a slot
~~~~~~~~~~~~~~

The three beats of one RB must arrive in the order 0, 1, 2 with no other beat
between them. Beat k holds REs 4k to 4k + 3, RE j at bits
[32 (j mod 4) + 31 : 32 (j mod 4)] with I in the low half. An RB whose beats
break this order is not written. A slot must not be written between the start
of a job on it and its ``o_slot_free`` pulse. RBs that are not written keep
their old words, so a job must name only RBs written since the slot was last
freed.

The store takes one beat per cycle. ``o_wready`` is registered, gated with
``i_rst_n`` so that it is low in every reset cycle, the first one included, and
falls otherwise only if two compressed words wait for the RAM, which the read
schedule never causes (a read at most every six cycles against a word every
three).

Compression rule
~~~~~~~~~~~~~~~~

The 24 values v of an RB (I and Q of its 12 REs, 16-bit two's complement) are
coded with one exponent e:

- For e = 0, m = v. For e = 1 to 7, m = (v + 2^(e-1)) >>> e, computed
  without overflow (17 bits), with >>> an arithmetic shift (rounding half up).
- e is the smallest value in 0 to 7 for which every m of the RB lies in
  [-256, 255].
- If no e fits, e = 7 and every m is saturated to [-256, 255]. Only values
  from 32,704 up need it, since -32,768 gives m = -256 at e = 7.
- Decoding gives d = m x 2^e as a 16-bit s2.13 value. It always fits
  (255 x 128 = 32,640 and -256 x 128 = -32,768).

Examples: 32,703 codes as e = 7, m = 255 and decodes to 32,640; 32,704
to 32,767 give m = 256, saturated to 255, and decode to 32,640; -32,768 gives
m = -256 and decodes to -32,768.

The stored word is [3:0] e, then 9-bit mantissas from bit 4 up in the order
RE 0 I, RE 0 Q, RE 1 I, ... RE 11 Q, so the I mantissa of RE j is at
[4 + 18 j + 8 : 4 + 18 j] and the Q mantissa 9 bits above it.

Bin mapping
~~~~~~~~~~~

For a job with N = n_rb, subcarrier k = 12 rb + re (RB 0 at the lowest
frequency, k = 0 to 12N - 1) goes to:

- bin 0 (DC): zero;
- bins 1 to 6N: subcarriers 6N to 12N - 1 in order;
- bins 2048 - 6N to 2047: subcarriers 0 to 6N - 1 in order;
- every other bin: zero.

An RB outside [first_rb, first_rb + rb_cnt) gives zero bins and is not read.
The job must have first_rb + rb_cnt <= N <= 100.

Job timing
~~~~~~~~~~

- A job may be offered from the cycle after the last beat of its grid was
  taken. Its bin 0 comes in the latest of these cycles: a + 6 for a job taken
  in cycle a (valid and ready high), b + 12 when the last beat written into its
  slot was taken in cycle b, and the cycle after the running job's bin 2047.
  The b + 12 term holds the job until every RB of its slot has left the
  compressor, so the first RB read (RB N/2 at bin 1) is never stale. Bins 0
  to 2047 follow one per cycle with no gap, ``o_bin_sop`` with bin 0,
  ``o_bin_job`` valid with every bin.
- One job can wait behind the running one; ``o_job_start_ready`` is low while
  a job waits.
- ``o_slot_free[slot]`` pulses for one cycle three cycles before the job's
  bin 2047, after the last read of the slot. The latency from start to bin 0
  is within GRID_RD_LAT_MAX = 32.
- Every job taken gives all its bins and its slot pulse, the waiting one
  included, also across a relock flush. The unit has no flush input,
  because ``tba_sched`` returns a started job's pages only at its
  ``i_job_done``, and a job dropped here would never reach the IFFT.
- ``o_busy`` is high while a beat is being compressed or written, a job waits,
  or bins are being produced.
