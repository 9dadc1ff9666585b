Peak cancellation
-----------------

``tba_cfr`` has two cancellation stages in series. Each stage takes one
antenna sample per cycle, antennas in turn, finds the peaks of every antenna
above its threshold and subtracts a scaled copy of a software-loaded pulse
centred on each peak. The second stage works on the output of the first.

Timing
~~~~~~

- Each stage has a fixed latency of CFR_STAGE_LAT = 169 cycles, so the unit
  has CFR_LAT = 338. ``valid``, ``ant``, ``gate`` and ``sof`` leave with
  their sample unchanged.
- A bypassed stage has the same latency and passes every sample unchanged.
  It finds no peaks and raises no event.

Peaks
~~~~~

With P(n) = I(n)^2 + Q(n)^2 of one antenna's samples and A the stage's
``cfr_thresh`` (s2.13 units), sample n is a peak when::

  P(n) > A^2,  P(n) >= P(n - 1)  and  P(n) > P(n + 1).

On a plateau of equal values the last sample is the peak. After a lock the
sample before the first one counts as zero, and the last sample before a
lock is never a peak.

For a peak the stage forms c = (abs(x(n)) - A) e^(j arg x(n)) with a 12-step
CORDIC (vectoring, then rotation back through the same directions) and adds
-c p[k] to sample n - h + k for k = 0 to len - 1, where len is
``cfr_pulse_len``, h = floor((len - 1) / 2) and p is the complex s1.14 pulse
table. Tap h therefore lands on the peak. The sum of all pulses present on a
sample is rounded half up to s2.13, subtracted, and the result is saturated
to 16 bits. ``o_evt.sat_cfr`` counts each saturated output sample of either
stage, through the same one-cycle deferral as the skip events below. Its
backlog holds 15 events, so the count can fall short only if both stages
saturate on nearly every sample for a long time.

Pulse generators
~~~~~~~~~~~~~~~~

Each stage has four generators per antenna.

- A peak takes the lowest-numbered free generator of its antenna.
- A generator taken by the peak at sample n is free again for a peak at
  sample n + len - h + 32 or later. For len = 63 that is 64 samples.
- A peak that finds no free generator is skipped and counted by
  ``o_evt.cfr_skip``. Both stages feed the one event bit, and an event that
  meets the other stage's event in the same cycle is sent one cycle later,
  so none is lost.

Frame bank fields
~~~~~~~~~~~~~~~~~

The stage settings are ``cfr_thresh[s]`` and ``cfr_bypass[s]`` from
``i_cfg``, and the pulse table with its length. The table arrives on
``i_tbl_wr`` after every commit (``id`` = TBL_PULSE, taps 0 to 63, ``last``
on tap 63) and is written into the one of two banks that is not the latest
complete one. ``cfr_pulse_len`` is read from ``i_cfg`` with the last tap and
kept with its bank. On ``last`` that bank becomes the latest. Window words on
``i_tbl_wr`` are ignored.

Each stage takes all four settings for each antenna separately, when that
antenna's frame marker (``sof``) enters the stage. From that sample on, the
stage uses the threshold and bypass of ``i_cfg`` and the latest bank as they
were in the marker's cycle, until the antenna's next marker. A peak at
sample n uses the settings in force for sample n, and its whole pulse (all
len taps, including taps that land on samples before the marker) comes from
that bank and length. A pulse of the previous frame therefore keeps the old
table on samples after the marker. A sample whose frame bypasses the stage
leaves it unchanged, also where a pulse of the other frame would land on it. Stage 1 switches when the marker leaves
stage 0, and antennas with different delays switch at their own frame
starts.

Before the first marker after a reset or a lock, the stage follows the frame
bank and the latest pulse bank as they change. A bank that has never been
loaded acts as a pulse of zeros. ``cfr_pulse_len`` of 0 acts as 1, and
values above 64 act as 64.

A commit comes at most once per frame and at least LOOKAHEAD cycles before
the frame start reaches the output, so a load never writes a bank that a
stage or a running pulse still uses. An assertion checks this.

After a relock the timer drains the back end before the next lock, so the
unit holds no sample at a lock and no pulse of the old stream runs into the
new one. A pulse cut short when its stream stops is cleared by the lock, and
the first commit after the lock finds both banks free. An assertion checks
that no sample has entered the unit in the CFR_LAT cycles before a lock.

Designing the pulse
~~~~~~~~~~~~~~~~~~~

The pulse should remove the excess within the carriers' bands only. We use
a windowed sinc per carrier, shifted to the carrier's offset and summed, with
the centre tap at exactly one::

  p[k] = w[k] / N x sum over carriers c of sinc(B (k - h) / fs) e^(j 2 pi f_c (k - h) / fs)

for k = 0 to len - 1, with sinc(t) = sin(pi t) / (pi t), fs = 122.88 MHz, B
the occupied bandwidth of a carrier, f_c its NCO offset, N the number of
carriers and w[k] = 0.5 - 0.5 cos(2 pi (k + 1) / (len + 1)) a Hann window.
Each tap is written as round(16384 p[k]) in I and Q.

Measured results
~~~~~~~~~~~~~~~~

The unit testbench drives four antennas with independent OFDM-like signals:
two carriers of 1,200 QPSK subcarriers at 15 kHz (8,192-point symbols at
122.88 Msps) offset by -15 MHz and +22.5 MHz, 4,000 LSB rms, both stages at
A = 10^(8/20) x rms = 10,048, and the pulse above with len = 63 and
B = 18 MHz. EVM is measured per carrier on the subcarriers against the clean
input.

===================  =========  =======  ========  =============  =============  =====
Run                  Simulator  PAPR in  PAPR out  EVM carrier 0  EVM carrier 1  Skips
===================  =========  =======  ========  =============  =============  =====
4 symbols, seed 2    simulator  9.54 dB  8.02 dB   2.05 %         2.05 %         0
4 symbols, seed 3    simulator  9.65 dB  8.03 dB   2.01 %         2.02 %         1
16 symbols, seed 12  simulator  9.74 dB  8.03 dB   2.14 %         2.14 %         0
4 symbols, seed 2    Verilator  9.34 dB  8.02 dB   1.74 %         1.74 %
16 symbols, seed 12  Verilator  9.56 dB  8.02 dB   1.93 %         1.92 %
===================  =========  =======  ========  =============  =============  =====

The targets are at most 8.5 dB PAPR and at most 5 % added EVM per carrier.
A 4-symbol run has 4 x 32,768 samples and a 16-symbol run 4 x 131,072.
PAPR is taken at a probability of 10^-4 over all four antennas. The two
simulators draw different random data from the same seed, and only the
first one counts skips in this table.
