Interpolation
-------------

``tba_duc`` holds one HB1 and one HB2 datapath, each shared by the eight
streams. Both are instances of one kernel, ``tba_duc_hb``, which forms the
odd phase of a half-band x2 interpolator. Its per-stream state is a shift
register with one entry per stream and tap, shifted once per step of the
rotation, so the current stream's sample k steps back sits at a fixed
position and no multiplexer is needed to read the state.

Kernel
~~~~~~

=========  ============================================================
Parameter  Meaning
=========  ============================================================
DATA_W     width of I and Q of a history sample
SIDE_W     bits carried with each sample (gate and sof)
DEPTH      streams sharing the kernel, the spacing of a stream's taps
PAIRS      coefficient pairs of the odd phase
COEF       odd-phase coefficients, index 0 the innermost pair
SUM_W      width of the products and of the adder tree
SHIFT      bit at which the caller rounds, HALF = 2^(SHIFT - 1)
=========  ============================================================

The kernel contains the history, one pre-adder per pair, two constant
multipliers per pair (I and Q) and a pairwise adder tree with one register
per level. The rounding constant joins the unpaired term of the first level
with an odd number of terms, which needs PAIRS not to be a power of two. The
last addition is left unregistered and goes to the caller's own output
register, which then shifts, truncates or saturates, so both filters keep
the pipeline they had before the kernel was shared. The sum appears
2 + ceil(log2(PAIRS)) cycles after the sample, and the centre tap
``o_centre`` is given unregistered for the caller's tag pipeline.

HB1
~~~

HB1 (``tba_duc_hb1``) takes one input beat every two cycles and wraps the
kernel with PAIRS = 6 and SUM_W = 36. Its history is
an 88-entry shift register (eight streams times eleven past samples) of
34-bit entries (sample, gate, sof), shifted on every input beat. For input
x[q] of stream s it computes the pair

- u[2n] = x[n] and
- u[2n + 1] = sum over p of a_p (x[n - p] + x[n + 1 + p]), p = 0 to 5,

with n = q - 6. Six pre-adders, twelve constant multipliers (I and Q in
parallel, busy every other cycle) and a three-level adder tree give the pair
six cycles after the input, with the rounding constant added in the second
level. The even output copies the input, so it is exact.

HB2
~~~

HB2 is a kernel instance in ``tba_duc`` with PAIRS = 3 and SUM_W = 41. It
runs one step per cycle, in the order k = 8e + s over 16 cycles: stream
s on its even HB1 output (e = 0) and eight cycles later on its odd one
(e = 1). Every stream therefore comes back every eight cycles, and the HB2
history is a 40-entry shift register (eight streams times five past samples)
shifted every cycle. The pairs from HB1 wait in one hold register per stream
until their two steps, which read them before the next input round
overwrites them.

Each step produces two 122.88 Msps samples: the centre tap (an HB1 output
rounded to 16 bits) and the filtered odd sample (three pre-adders, six
constant multipliers, two adder levels, rounding and saturation). An odd step
gives samples j = 0 and 1 of a 30.72 Msps group and the following even step
j = 2 and 3, eight cycles later.

Output
~~~~~~

The samples are kept in 32 registers (stream times j) and read out in output
order, antenna a and sample j being shown at the phase with
4j + a = out_time - DUC_LAT modulo 16. A register lives at most nine cycles
before its next write, which bounds DUC_LAT to 147 to 154; we use 150. The
DUC tracks the output-time phase itself from the input beats' stream numbers.

Every multiplier has constant coefficients and is written as two partial
products on the coefficient halves, summed in the second stage.

Storage
~~~~~~~

A Yosys count of the elaborated unit gives 8,753 flip-flops. The state that
any implementation needs is the HB1 history (2,992 bits) and the HB2 history
(1,680 bits). The hold and output registers (1,760 bits) pay for the
time-shared schedule, and the rest is pipeline, mostly the partial products
of the 18 multipliers.

Unit tests
~~~~~~~~~~

``dv/unit/duc/tb_duc`` feeds all eight streams in the ``tba_cpw`` rotation and
compares every output sample of every antenna and carrier with a
real-arithmetic model of the two filters written in the testbench. A sample
passes within 0.6 LSB. Gate and sof are compared exactly.

=============  =============================================================
Test           Content
=============  =============================================================
impulse        one impulse per stream at its own position, so the exact centre
               sample checks the latency contract and every other stream
               stays at its own model
random         full-band random input on all streams, random gates
independence   busy even streams next to silent odd streams, which must stay
               exactly zero
saturation     full-scale alternating input on one stream, saturated samples
               and the ``sat_duc`` count against the model
relock         input stopped in mid-stream, lock, new input, which must not
               see the old state
noise          complex noise at -15 dBFS rms, added noise below -70 dBc
=============  =============================================================

Moving DUC_LAT to 146 or 155 makes the impulse and random tests fail, and
every value from 147 to 154 passes them.

The shared kernel replaced two copies of the same structure without
changing a bit of the output or the latency. We showed this in three steps:

- the equivalence check proves the unshared RTL equal to its synthesized
  netlist, and the new RTL equal to its own,
- the two netlists are identical, 22,560 cells and 9,098 flip-flops each,
  except for the names of 6,732 internal instances and nets, which map one
  to one,
- the unit tests pass unchanged in both simulators.

A direct check of the old netlist against the new RTL ended without a
verdict, as it found no relation between registers that had all been
renamed.
