Forward FFT (tba_rxfft)
-----------------------

``tba_rxfft`` computes the forward 2048-point FFT of each uplink window and
of each PRACH sequence and writes the bins that the packer sends back into
the job's first pool pages, in the packer's order. The job's other pages go
back to the allocator as soon as their samples are read. It reads the samples through pool port RX_POOL_PORT_FFT, turns each
one by the half-subcarrier rotation, conjugates it and feeds an instance of
the downlink IFFT ``tba_fft``. The IFFT's output is conjugated again and
written through the same port. The conjugate of the IFFT of the conjugate is
the forward FFT, so the receive path needs no FFT of its own. Jobs run one
sample per cycle with no gap between them, and every job leaves on the done
port in the order the unit took it.

Ports
~~~~~

==================  ====  ===============  ==============================================================
Port                Dir   Type             Meaning
==================  ====  ===============  ==============================================================
``i_clk``           in    1                491.52 MHz clock
``i_rst_n``         in    1                synchronous reset, active low
``i_job_valid``     in    1                a job is offered
``i_job``           in    rx_job_t         the job record, held while ``i_job_valid`` waits
``o_job_ready``     out   1                the unit takes the job in this cycle
``o_rd_en``         out   1                pool read request
``o_rd_page``       out   7                page of the read
``o_rd_addr``       out   8                word of the read
``i_rd_valid``      in    1                read data, POOL_RD_LAT = 4 cycles after the request
``i_rd_data``       in    cplx16_t         sample, s2.13
``o_wr_en``         out   1                pool write request
``o_wr_page``       out   7                page of the write
``o_wr_addr``       out   8                word of the write
``o_wr_data``       out   cplx16_t         bin, s2.13
``o_done_valid``    out   1                a job is finished
``o_done``          out   rx_job_t         the job record as taken, with ``sat`` updated
``i_done_ready``    in    1                the consumer takes the finished job
``o_ret_valid``     out   1                a page goes back in ``o_ret_page``, held until taken
``o_ret_page``      out   7                the returned page
``i_ret_ready``     in    1                the scheduler takes the return
``o_busy``          out   1                a job is inside the unit
``o_evt``           out   rx_evt_t         ``sat_fft`` only
==================  ====  ===============  ==============================================================

Every output is a register, and ``o_job_ready``, ``o_rd_en``, ``o_wr_en``,
``o_done_valid`` and ``o_ret_valid`` are also gated by ``i_rst_n``.

Jobs
~~~~

The unit keeps a retire queue of four jobs. A job enters it when taken and
leaves it when handed over on the done port. The unit takes a job when the
queue has room and the read issue is idle or in the last of the 2,048 input
cycles of its current job. ``o_job_ready`` follows exactly that rule, so a
job offered in time starts its reads in the cycle after the previous job's
last sample, and symbol jobs run back to back at one sample per cycle.

- A symbol job (``prach`` = 0, ``lost`` = 0) of N RBs keeps
  K = (12N + 255) / 256 pages (five at 100 RBs, one at 6 RBs). Its page list
  holds the last K parts first (see the window unit), so the unit reads
  sample n (0 to 2047) from page ``pages[(n / 256 + K) mod 8]``, word
  ``n mod 256``, in natural order, one read per cycle. Only the bins of its
  12N subcarriers are written: subcarrier i (0 to 12N - 1) is bin
  (i - 6N) mod 2048 and goes to page ``pages[i / 256]``, word ``i mod 256``.
- A PRACH job (``prach`` = 1) reads its 1,024 samples from ``pages[0]`` to
  ``pages[3]`` in the same way and then feeds 1,024 zeros without reading.
  Bin 2m of the IFFT is bin m of the sequence's 1024-point DFT. Only bins
  m = -419 to 419 (format 4: -69 to 69) are written, in the packer's order:
  position i = (m + 419) mod 1024 (format 4: m + 69) goes to page
  ``pages[i / 256]``, word ``i mod 256``. Formats 0 to 3 keep their four
  pages and format 4 keeps one. ``pages[4]`` to ``pages[7]`` are never used.
- A lost job (``lost`` = 1) makes no read or write. It takes a place in the
  queue and leaves in its turn. Taking it costs the read issue one cycle, so
  the next FFT job starts one cycle later.

Every page that a job does not keep is returned on ``o_ret_valid`` in the
cycle after its last read request, so the page read as part p goes back in
cycle r + 256 p + 256. A symbol job returns parts 0 to 7 - K (at 100 RBs
parts 0, 1 and 2 at r + 256, r + 512 and r + 768, list entries 5, 6 and 7),
and a PRACH job of format 4 returns ``pages[1]`` to ``pages[3]`` at r + 512,
r + 768 and r + 1,024. The return holds until ``i_ret_ready``. Returns are at least 256
cycles apart, and the unit asserts that a return never meets a waiting one,
so the scheduler must take each return within 256 cycles. ``o_done`` still
carries all eight page fields, and the packer reads only the kept ones.

The IFFT writes bin k through a virtual page ``k / 256``, word ``k mod 256``.
The unit turns it into the position by one 11-bit add of the job's offset
(6N, or 419 or 69 on the even bins' index m), keeps the write when the
position is below the bin count, and takes the page from the job's list by
the position's top three bits. The offset of each retire queue entry is
loaded with the job, so the translation needs no search.
``o_done`` is the record as it was taken, except that ``sat`` is set when the
record came with it set or when a value of the job saturated (see below).
``o_done`` holds while ``o_done_valid`` waits for ``i_done_ready``.
``o_busy`` is high in every cycle after a job was taken up to and including
the cycle in which the last job inside is handed over.

The bins of a job overwrite its own samples. Its first write comes 2,104
cycles after its first read, at least 57 cycles after its last read, so no
page is written before the job has read it. Writes of one job never touch
the pages of a job that is still reading, provided that the scheduler gives
jobs in flight distinct pages. The unit asserts both rules, and also that a
write names a kept page, that a returned page is a page of the reading job
that it does not keep, that no page is returned twice and that no page is
written after its return.

Timing
~~~~~~

Cycle r is the cycle of a job's first read, which is the cycle after the one
in which the job was taken. The IFFT writes its outputs in bit-reversed
order, so output j (0 to 2047) carries bin ``bitrev11(j)``.

============================================  ================================================
Event                                         Cycle
============================================  ================================================
read of sample n                              r + n
sample n at the IFFT input                    r + n + 11
return of the page of part p, not kept         r + 256 p + 256, held until taken
write of IFFT output j (symbol job)           r + 2104 + j, when its bin is one of the 12N
last possible write of a symbol job           r + 4151
write of bin 2m of a PRACH job                r + 2104 + bitrev11(2m), when m is written
earliest ``o_done_valid``                     r + 4153
earliest ``o_done_valid`` of a lost job       two cycles after it was taken
============================================  ================================================

``o_done_valid`` of a job rises in the cycle after the later of its earliest
cycle and the handshake of the job before it.

Function and scaling
~~~~~~~~~~~~~~~~~~~~

For a symbol job the unit computes

  X[k] = 2^-S sum over n of x[n] exp(-j pi n / 2048) exp(-j 2 pi k n / 2048)

and for a PRACH job, with x[n] = 0 for n of 1,024 and above and no rotation,

  X[2m] = 2^-S sum over n < 1024 of x[n] exp(-j 2 pi m n / 1024),

the 1024-point DFT of the sequence. S is the number of set bits of the job's
``fft_shift``. Bit i halves the output of butterfly stage i, and stage 0 is
the first of eleven stages, the one that combines samples n and n + 1024.
Inside the IFFT the path is 18 bits for I and Q (s2.15), and samples and bins
are 16 bits (s2.13).

Rounding
~~~~~~~~

1. Rotation. ``tba_mix_nco`` at phase ``n x 2^20`` gives c_n and s_n in
   s1.16, close to cos and sin of pi n / 2048. At n = 0 they are exactly
   65536 and 0, at n = 512 both are exactly 46341, and at n = 1024 they are
   exactly 0 and 65536. The products x[n] (c_n - j s_n) are exact, and each
   part of the rotated sample y[n] is rounded half to even to s2.13. I saturates to [-32768, 32767] and
   Q to [-32767, 32767], so that the conjugate fits in 16 bits. A PRACH job
   uses phase 0, which passes every sample unchanged, except that a Q of
   -32768 saturates to -32767.
2. IFFT. The IFFT gets u = conj(y) and rounds as its own section describes:
   half to even at the output of each stage whose shift bit is set, after
   each of the five twiddle products and at the output from s2.15 to s2.13.
3. Output. The bin is the conjugate of the IFFT output. A Q of -32768 from
   the IFFT becomes 32767.

Round half to even is odd-symmetric, r(-v) = -r(v), and a conjugation only
negates imaginary parts. Every rounding in the IFFT therefore gives, after
the output conjugation, exactly the value that the same rounding would give
on the forward value. The unit is a forward FFT with twiddles cos - j sin
from the same s1.14 table, rounded half to even at the same points. Round
half up would not survive this, because on the imaginary parts it would turn
into round half down. Saturation mirrors in the same way: inside the IFFT
the forward I saturates to [-131072, 131071] and the forward Q to
[-131071, 131072], and the written Q never falls below -32767.

Saturation
~~~~~~~~~~

``o_evt.sat_fft`` is high in each cycle, a cycle after its cause, in which a
rotated sample saturated, the IFFT raised its own ``sat_fft`` event, or a
written bin saturated in the conjugation. For a PRACH job a saturation inside
the IFFT counts whether it hits an even or an odd bin, and the conjugation
counts only on written bins.

The ``sat`` bit of a job is set only by saturations of the job's own values:
its rotated samples, its values inside the IFFT and its written bins. The
IFFT names the job of each saturated value by its IFFT job id, whose ``seq``
field is the job's place in the retire queue, so back-to-back jobs never mark
each other.

Shift schedules
~~~~~~~~~~~~~~~

We chose the schedules with a bit-accurate model of the unit
(``dv/unit/rxfft/rxfft_model.py``), which matches the RTL bit for bit on
every bin of 110 test jobs. For each S the search runs every placement of S
shifts over 12 random cases and keeps those whose internal values and bins
all stay below 0.65 of full scale. Among the placements within 0.1 dB of the
best signal-to-error ratio we take the one with the lowest peak, because the
received level is less certain than the transmitted one. Levels are complex
rms relative to 1.0 (8192 LSB). An ADC at about -10 dBFS with two carriers
gives streams of about -13 dBFS after the down-converter.

Symbol cases are 100-RB windows of random QPSK, 16QAM and 64QAM on every
subcarrier and DFT-spread (SC-FDMA) blocks over the whole allocation. PRACH
cases are one to three Zadoff-Chu preambles over bins -419 to 419 at random
roots and cyclic shifts, half of them with noise of equal power.

=======  ===  ================  ==================  ==========  ==============  =============
Job      S    ``fft_shift``     stages shifted      min SER     largest value   output rms
=======  ===  ================  ==================  ==========  ==============  =============
symbol   5    0x352             1, 4, 6, 8, 9       70.3 dB     0.35 to 0.38    0.32 of 1.0
PRACH    5    0x6C8             3, 6, 7, 9, 10      71.0 dB     0.45 to 0.48    0.22 of 1.0
=======  ===  ================  ==================  ==========  ==============  =============

We recommend 0x352 as the receive default RX_FFT_SHIFT_DEFAULT and 0x6C8 for
PRACH. With one shift less, every symbol placement exceeds 0.65 of full scale
and the best PRACH placement reaches 0.645. With one shift more the ratio
drops by 3 dB (symbols) and 6 dB (PRACH). On the 30 symbol cases of the
sweep below the downlink schedule 0x2AD gives 65.9 dB, against 70.2 dB.

The level sweep below takes 30 cases per level. Both schedules are clear of
saturation at -7 dBFS and saturate at -4 dBFS, so they leave 6 to 9 dB above
the nominal level.

==========  ===================  ==================  ==================  ==================
Level       symbol 0x352 SER     largest value       PRACH 0x6C8 SER     largest value
==========  ===================  ==================  ==================  ==================
-25 dBFS    58.2 dB              0.10                58.9 dB             0.12
-19 dBFS    64.1 dB              0.19                64.8 dB             0.24
-13 dBFS    70.2 dB              0.38                70.9 dB             0.48
-10 dBFS    73.2 dB              0.53                73.7 dB             0.67
-7 dBFS     75.9 dB              0.75                76.6 dB             0.95
-4 dBFS     saturates            1.0                 saturates           1.0
==========  ===================  ==================  ==================  ==================

The command ``python3 dv/unit/rxfft/rxfft_model.py --shifts 4 5 6`` repeats
the search (``--kind prach`` for PRACH), and ``--sweep 0x352 --dbfs ...``
the sweep.

Accuracy
~~~~~~~~

Outside saturation every rounding adds an independent error. The rotation
adds a variance of 1/12 LSB^2 per part and sample (symbol jobs only), which
reaches a bin as 2048 / 12 / 4^S. A shifted stage adds 1/8 internal LSB^2
(1/128 output LSB^2), since half of its values are exact and the other half
move by half an internal LSB. A twiddle product adds 1/12 internal LSB^2.
An error made at the output of stage s reaches each bin through 2^(10 - s)
paths of unit gain, and each later shifted stage halves it. The output rounding adds 3/32 LSB^2. The rms error
sigma of one part of one bin is the square root of the sum:

=================  ==========  ===================
Schedule           Job         sigma (LSB)
=================  ==========  ===================
0x352              symbol      0.586
0x2AD              symbol      0.508
0x6C8              PRACH       0.355
=================  ==========  ===================

The quantization of the twiddles and the NCO adds an error that grows with
the bin, measured at about 4 x 10^-5 of its magnitude (-87 dB). The error
bound of each part of a bin X[k] is

  0.5 + 6 sigma + 10^-4 abs(X[k]) LSB.

The model measures 0.54 LSB rms against the predicted 0.586 for 0x352 and
0.356 against 0.355 for PRACH. Over 947 symbol and PRACH jobs of the unit
testbench (seven tests, ten seeds) the largest error was 2.8 LSB, or 4.9
sigma. The signal-to-error ratio per job was at least 70.0 dB for symbols
and 70.7 dB for PRACH at -13 dBFS with the recommended schedules, 66.2 dB
with 0x2AD, 66.6 dB on noise-like windows at about -16.5 dBFS and 64.1 dB at
-19 dBFS. Impulses at samples 0, 512 and 1024 give bins that are known
exactly, ties included, and 400 such jobs matched on every bin. A
deterministic worst case, with every rounding at its limit and in phase, is
tens of LSB and is not a useful bound.

Reset
~~~~~

A reset drops every job inside the unit, with the IFFT's. No read, write,
done or event follows for them, and their pages may be partly written.
``o_busy`` is low from the first cycle after the first reset edge. No job is
taken while ``i_rst_n`` is low, and a job can be taken in the first cycle
after it rises.
