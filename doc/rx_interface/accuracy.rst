Accuracy
--------

We check every received bin against a double-precision model of this
specification. The model takes the ADC samples as they were driven, with zero
in each slot whose valid was withheld, runs the DDC reference model of the
down-converter notes without its roundings (phase, mix, both
``resample_poly`` decimators, gain, saturation to 16 bits), cuts each window
at ``t_sym + cp - FFT_ADV`` and computes
``X = numpy.fft.fft(x * exp(-j pi n / 2048)) / 2**S``. The design may differ
from it only by its roundings. This section gives that difference as a bound
per I or Q of a bin, and the matching rule for compressed RBs.

Error sources
~~~~~~~~~~~~~

The roundings are independent of one another and of the signal, so their
variances add. A term that is only bounded, not known to be uniform, enters
with its bound squared, which can only overstate it. With g = gain / 32768,
A_j the absolute-tap chain of the down-converter notes at stream sample j,
sums over the 2048 samples of the window and S the number of set bits of
FFT_SHIFT, one part (I or Q) of a bin sees:

==============================  ===========================  ===========================================
Source                          Size at the source           Variance in one part of a bin (LSB^2)
==============================  ===========================  ===========================================
stream sample rounding          uniform, 0.5 LSB             2048 / 12 / 4^S
DDC internal roundings          at most 0.0905 g             sum of (0.0905 g)^2 / 4^S
DDC NCO                         at most 2.9 x 10^-5 g A_j    sum of (2.9 x 10^-5 g A_j)^2 / 4^S
rotation rounding               uniform, 0.5 LSB             2048 / 12 / 4^S
FFT stages and twiddles         as the FFT notes give        V_FFT, see below
rotation NCO and twiddle table  4 x 10^-5 of the bin (rms)   (10^-4)^2 mean(abs(X)^2) / 2
output rounding                 at most 0.5 LSB              none, added in full
==============================  ===========================  ===========================================

V_FFT is the FFT notes' sum without the output rounding: 1/128 LSB^2 at each
shifted stage and 1/192 LSB^2 after each of the five twiddle products, each
carried to the bin by doubling at every later stage and quartering at every
later shifted stage. It is 0.083 LSB^2 for 0x352 and 0.091 for 0x353. The
relative term uses the model's bins over all 2048 bins of the window, not
only the carrier's, because a table error spreads a strong bin's error over
the others. We take it 2.5 times the measured 4 x 10^-5.

Bound
~~~~~

With sigma the square root of the sum of the variances, each part of bin k
must lie within

  B_k = 0.5 + 7 sigma + 10^-4 abs(X_k) LSB

of the model. Seven sigma leaves a tail of 2.6 x 10^-12 per value, against
about 10^6 values in a long run. The last term repeats the FFT notes' own
bound for the part of the table error that follows the bin. A model value
outside the 16-bit range is compared after saturation.

For the stimulus of the tests (ADC at -10 dB below 32,768 rms, streams up to
0.3 of 1.0 rms, bins of 0.35 to 0.75 of 1.0 rms) the terms come to:

======  =========  ===========  ==========  ===========
RB      shift      sigma (LSB)  B_k (LSB)   bin rms
======  =========  ===========  ==========  ===========
6       0x357      0.32-0.36    3.0-3.7     2,800-4,600
15-25   0x353      0.44-0.48    4.0-4.5     4,000-4,800
50-75   0x352      0.67-0.72    5.8-6.4     3,700-6,100
100     0x352      0.69-0.71    5.8-6.1     3,500-4,100
======  =========  ===========  ==========  ===========

``dv/rxmodel/rx_budget.py`` prints these terms for any seed. As a check of
the FFT terms we fed the FFT notes' bit-accurate model with the model's
stream samples rounded half up: over 2,020 windows (2.9 million values) the
error had an rms of 1.01 sigma, the largest was 0.62 of B_k, nothing
saturated, and the ratio per window was at least 68.5 dB. The DDC's internal
and NCO terms were not part of that check.

Besides the bound, every uncompressed symbol of a 100-RB carrier must reach a
signal-to-error ratio of 60 dB per antenna (model energy over error energy
over the carrier's bins). The figures above predict about 70 dB.

Saturation status
~~~~~~~~~~~~~~~~~

A symbol's saturated status on an antenna must be set when a model value
lies beyond the 16-bit range by more than its B_k, or, compressed, above
32,703.5 by more than B_k (the packer saturates from 32,704). It must be
clear when every model value stays inside those limits by more than its
B_k and no value of the symbol inside the FFT came near the FFT's own range.
Between the two either is accepted. A value can saturate inside the FFT
while the symbol's bins end up in range, because later stages shift, and
the status is then set, as the slot format defines it.

Compressed RBs
~~~~~~~~~~~~~~

The packer compresses the design's own bins, which lie within B_k of the
model. Decoding m 2^e gives back a value within 2^(e-1) of the bin for e from
1 to 6 and exactly for e = 0. At e = 7 a saturated value (32,704 and up)
decodes to 32,640, so we allow 128. Each decoded value must therefore lie
within B_k + 2^(e-1) of the model (B_k at e = 0, B_k + 128 at e = 7).

The exponent follows from the bins. The smallest e that fits grows with the
magnitude of each value, so e must lie between the exponent of the model's
values moved toward zero by B_k and that of the values moved away from zero
by B_k, both taken as the nearest integers inside the interval and limited to
16 bits. The mantissas alone must also show that e is the smallest: for e of
1 or more at least one mantissa is 128 or above or -128 or below, because
otherwise every value would have fitted at e - 1.

PRACH bins
~~~~~~~~~~

For each stream and repetition of a taken occasion the model takes its
double-precision stream samples from the occasion's first CP sample on and
follows the reference model of the PRACH notes: the occasion's NCO with
phase 0 at that sample, both half-bands and h6 through ``resample_poly``, the
capture sample saturated to 16 bits without rounding, then
``numpy.fft.fft`` of the 1,024 capture samples divided by 2^S, S the number
of set bits of the occasion's PRACH_SHIFT. Bins -419 to 419 (format 4: -69
to 69) are compared. The FFT unit computes exactly this DFT for a PRACH job,
with no rotation.

The design differs from the model by the stream samples' own error (DDC),
by the PRACH path's roundings and NCO and by the FFT. One part of a bin
sees:

==============================  ==================================================================
Source                          Variance in one part of a bin (LSB^2)
==============================  ==================================================================
stream samples (DDC rules)      G sum of v_j / 4^S, with v_j = 1/12 + (0.0905 g)^2 +
                                (2.9 x 10^-5 g A_j)^2
PRACH internal and NCO          sum over the capture of (c + 2.9 x 10^-5 A_p)^2 / 4^S
capture rounding                1024 / 12 / 4^S
FFT stages and twiddles         V_FFT of the PRACH_SHIFT schedule
table errors                    (10^-4)^2 sum of abs(x_p)^2 / 4^S / 2
biases                          none, added in full (below)
output rounding                 none, 0.5 LSB added in full
==============================  ==================================================================

The sum over j runs over the stream samples that reach the capture, from
the chain's half-length (211 Ts, format 4 15 Ts) before the first capture
sample to as far after the last. G is the largest power gain from one
stream sample to a bin, taken over the decimator's phases r and the
returned bins: the largest abs(H_r)^2, H_r the transform at the capture
rate of the chain taps r, r + D, r + 2D, and so on. It is 1.0223 / 24^2 for
formats 0 to 3 and 1 / 4^2 for format 4, because the filters pass only the
capture band, and about 1/24 (1/4) of the stream's error power reaches it.
c is 0.3594 for formats 0 to 3 and 0.0790 for format 4, and A_p is the
PRACH chain with absolute taps applied to abs(x) at capture sample p, both
as the PRACH notes give them. Like the DDC terms, these bounded terms enter
with their bound squared. V_FFT is 0.0326 LSB^2 for 0x6C8.

Three roundings have a mean. The PRACH mix truncates (-2^-6 LSB), and the
h6 input and the format 4 capture round half up from 3 and 5 dropped bits
(+2^-6 LSB). At the 0 Hz of the capture they give bin 0 a bias of at most
2^-5 x 1024 / 2^S. The DDC's own truncation gives the stream -2^-6 g LSB at
the carrier's 0 Hz, which the PRACH NCO moves to bin -F / 2^32 x 30.72 MHz /
spacing, so that bin gets up to 1.01 x 2^-6 g x 1024 / 2^S (spread by the
Dirichlet kernel when the word is off the bin grid). With beta_k these
biases, each part of bin k must lie within

  B_k = 0.5 + 7 sigma + 10^-4 abs(X_k) + beta_k LSB

of the model. For the PRACH stimulus of the tests (preambles 1 to 4 dB
below the data power of their six RBs, streams near 0.3 of 1.0 rms) the
terms come to:

=========  ======  ===========  ==========  ===========
Formats    RB      shift        sigma       B_k (LSB)
=========  ======  ===========  ==========  ===========
0 to 3     6-15    0x7C8        0.34-0.40   2.9-4.0
0 to 3     25-75   0x6C8        0.62-0.74   4.9-6.8
0 to 3     75-100  0x6C0        1.19-1.22   8.9-11.3
4          6-100   0x6C8-0x7F8  0.15-0.42   1.6-4.7
=========  ======  ===========  ==========  ===========

The bins have an rms of 900 to 2,100 LSB. ``rx_budget.py prach SEEDS``
prints the terms. The bounded PRACH term dominates sigma at four shifts
and fewer, so the bound is loose there.

As a check we rounded the model's stream samples half up and ran them
through the roundings of the PRACH notes' precision table and then through
the FFT unit's bit-accurate model, whose ``tba_mix_nco`` model also served
as the PRACH NCO. Over 540 repetitions and antennas of all five formats
the largest error was 0.56 of B_k, and the rms error was 0.53 to 1.10 of
sqrt(sigma^2 + 3/32), the output rounding included. The DDC's internal and
NCO terms were not part of that check.

Every repetition must also reach 60 dB per antenna (model energy over error
energy over the returned bins). The capture band holds only a small part of
a wide carrier, and nothing in the PRACH path adds gain, so the rounding of
the capture sample to s2.13 sets this ratio. In the check above it was 62.8
to 69 dB, and 63 to 64 dB on 100-RB carriers. The stimulus therefore puts
the stream gains of a PRACH test at the top of their range.

A bin's saturated status follows the symbol rule with B_k.

Preamble detection
~~~~~~~~~~~~~~~~~~

The returned bins of a repetition are correlated with the root sequence
x_u of its preamble (TS 36.211 5.7.2): the bins, in order from -419 (-69),
are multiplied by the conjugate of the N_ZC-point DFT of x_u, and the
N_ZC-point inverse DFT of the product gives the correlation. Index i is a
delay of i steps of T_SEQ / N_ZC, that is 24,576 / 839 = 29.29 Ts (0.954 us)
for formats 0 to 3 and 4,096 / 139 = 29.47 Ts (0.959 us) for format 4,
modulo N_ZC. A preamble with cyclic shift C_v (x_u(n + C_v)) sent with a
delay of d Ts peaks at index d / step - C_v modulo N_ZC. The largest
correlation value must lie less than one step from that index, on every
antenna, and at least 11 dB (format 4: 10 dB) above the mean of the
correlation. The largest value of a noise-like correlation of 839 (139)
values exceeds that in fewer than 1% of cases, and a preamble at the test
levels gives 20 to 28 dB (format 4: 12 to 19 dB).
