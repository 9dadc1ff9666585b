IFFT (tba_fft)
--------------

``tba_fft`` takes the 2048 bins of one job from ``tba_grid``, one per cycle,
computes their inverse DFT and writes the 2048 time samples into the job's
eight pool pages. Jobs may follow each other with no idle cycle, and the input
may be idle for any number of cycles between jobs. Each job carries its own
stage shifts and pages, so consecutive jobs with different fields are each
computed with their own.

Ports
~~~~~

=======================  ====  ======  ===========================================================
Port                     Dir   Width   Meaning
=======================  ====  ======  ===========================================================
``i_bin_valid``          in    1       a bin is presented in this cycle
``i_bin``                in    32      bin value, ``cplx16_t`` s2.13
``i_bin_sop``            in    1       this bin is bin 0 of a job (only with ``i_bin_valid``)
``i_bin_job``            in    93      ``ifft_job_t`` of the job, read with bin 0 only
``o_pool_we``            out   1       pool write in this cycle
``o_pool_page``          out   7       page of the write
``o_pool_addr``          out   8       word of the write within the page
``o_pool_wdata``         out   32      ``cplx16_t`` s2.13 time sample
``o_job_done_valid``     out   1       the job in ``o_job_done`` has written its last sample
``o_job_done``           out   5       ``job_id_t`` of the finished job
``o_busy``               out   1       at least one job is inside the unit
``o_evt``                out   13      ``evt_t``, only ``sat_fft`` is ever set
``o_sat_job_valid``      out   4       lane e names a job that saturated, one lane per job table entry
``o_sat_job``            out   4 x 5   ``job_id_t`` of lane e, the ``id`` of the job in that entry
=======================  ====  ======  ===========================================================

Of ``i_bin_job`` only ``id``, ``fft_shift`` and ``pages`` are used.

Input rules
~~~~~~~~~~~

- Bin k of a job is presented in cycle c + k, where c is the cycle of bin 0
  (``i_bin_valid`` and ``i_bin_sop`` high). The bins are in natural order and
  ``i_bin_valid`` stays high for exactly 2048 cycles.
- ``i_bin_valid`` is low outside a job. Bin 0 of the next job may come in
  cycle c + 2048 or any later cycle.
- The unit has no back-pressure and accepts a job in any cycle after reset,
  the first cycle with ``i_rst_n`` high included.

Output timing
~~~~~~~~~~~~~

The latency is constant, FFT_LAT = 2092 cycles (below FFT_LAT_MAX = 2150).

- Write j of the job (j = 0 to 2047) is presented in cycle c + 2092 + j, one
  write per cycle with no gap. It carries the sample of natural time index
  n = bitrev11(j), the bit-reversed value of j, and goes to page
  ``pages[n[10:8]]``, word ``n[7:0]``.
- The last write (j = 2047, n = 2047) is in cycle c + 4139, 2092 cycles after
  the last bin.
- ``o_job_done_valid`` is high for one cycle, in cycle c + 4140, with
  ``o_job_done`` equal to the job's ``id``.
- ``o_busy`` is high from cycle c + 1 and falls in the cycle after
  ``o_job_done_valid`` of the last job inside. No write happens while it is
  low.
- Writes of consecutive jobs keep their order. With back-to-back jobs the
  writes of the next job start in the cycle after the last write of the
  previous one.

Function and scaling
~~~~~~~~~~~~~~~~~~~~

With S the number of set bits in ``fft_shift``, the unit computes

  x[n] = 2^-S sum over k of X[k] exp(+j 2 pi k n / 2048),  n = 0 to 2047

in s2.13 at input and output. Bit i of ``fft_shift`` halves the output of
butterfly stage i, where stage 0 is the first of the eleven stages (the one
combining bins k and k + 1024). Internally the path is 18 bits for I and for Q
(s2.15, the input with two guard bits). Every rounding is convergent (round
half to even):

- at the output of each stage whose shift bit is set,
- after each of the five twiddle multiplications (s1.14 twiddles),
- at the output, from s2.15 to s2.13.

Values saturate to the 18-bit range at the output of an unshifted stage and of
a twiddle multiplier, and to the 16-bit range at the output. ``o_evt.sat_fft``
is high in each cycle, one cycle after the register that clipped, in which at
least one value of a job saturated anywhere in the unit, so the event counter
counts cycles, not values. Idle cycles between jobs never raise it.

The same cycle also names the jobs whose values saturated. The unit holds up
to four jobs in a job table, and ``o_sat_job_valid`` has one lane per entry.
Lane e is high when a value of the job in entry e saturated in any stage,
twiddle multiplier or the output, and ``o_sat_job[e]`` then carries that
job's ``id``, the id that ``o_job_done`` gives at its end. Several lanes can
be high in one cycle, because with back-to-back jobs the early stages work on
one job while the late stages and the output still work on the one before.
``o_evt.sat_fft`` is high exactly when at least one lane is high. A lane
names only the job whose sample saturated, never a neighbour, and the last
cycle in which it can name a job is that job's ``o_job_done_valid`` cycle.
Outside a lane's high cycles ``o_sat_job`` carries no meaning.
The lanes are built only when the parameter ``SAT_JOBS`` is 1, as in the
receive instance in ``tba_rxfft``. The downlink instance in ``tba_top`` is built
without them (``SAT_JOBS`` of 0), and there both lane outputs are held at zero.

Shift schedule
~~~~~~~~~~~~~~

For a grid of N resource blocks with unit average power per subcarrier
(rms magnitude 8192), the output rms is about sqrt(12 N) / 2^S of 1.0. We choose S
so that the output rms lies near 0.35 to 0.5 of 1.0, and place the shifts where
the accuracy is highest while every internal stage peaks below about 0.65 of
its full scale on random QPSK, 16QAM and 64QAM grids. The placement comes from
a search over every set of S stages with a bit-accurate model of the datapath.

======  ===  ==================  =================  =========================
RB      S    ``fft_shift``       stages shifted     output rms (of 1.0)
======  ===  ==================  =================  =========================
6       4    0x350               4, 6, 8, 9         0.53
15      5    0x361               0, 5, 6, 8, 9      0.42
25      5    0x2D1               0, 4, 6, 7, 9      0.54
50      6    0x35A               1, 3, 4, 6, 8, 9   0.38
75      6    0x353               0, 1, 4, 6, 8, 9   0.47
100     6    0x2AD               0, 2, 3, 5, 7, 9   0.54
======  ===  ==================  =================  =========================

FFT_SHIFT_DEFAULT in ``tba_pkg`` is the 100 RB schedule, 0x2AD. With 1200
loaded bins an unshifted output would exceed full scale, so a schedule with
fewer shifts than the table saturates on ordinary grids.

Accuracy
~~~~~~~~

The signal-to-error ratio below is measured in the unit testbench against a
double-precision IFFT of the same input bins, scaled by 2^-S. It is the
signal energy of the reference over the energy of the difference, over the
2048 samples of a job. Each row covers 30 random grids (seeds 1 to 3, ten grids each) with the
schedule above. No grid saturated.

======  ============  ============  ============  ==========================
RB      QPSK min      16QAM min     64QAM min     largest sample error (LSB)
======  ============  ============  ============  ==========================
6       77.8 dB       77.2 dB       77.2 dB       1.8
15      75.9 dB       75.7 dB       75.7 dB       1.4
25      77.3 dB       77.2 dB       77.2 dB       1.8
50      74.9 dB       74.8 dB       75.0 dB       1.5
75      76.5 dB       76.5 dB       76.4 dB       1.7
100     76.6 dB       76.6 dB       76.8 dB       2.0
======  ============  ============  ============  ==========================

An impulse on each of the 2048 bins (8192 on even bins, 20000 - 12000j on odd
ones), unscaled, gives at least 82.3 dB. The ratio falls when the output is small, because the 16-bit output
rounding then dominates (a full-band input with all eleven shifts set gives an
output near 0.05 rms and about 58 dB).

Reset
~~~~~

A reset drops every job inside the unit: no write, ``o_job_done_valid`` or
event follows for them, and ``o_busy`` is low from the first cycle after the
first reset edge. The pages of a dropped job may be partly written. The first
job after reset may present bin 0 in the first cycle with ``i_rst_n`` high.
