Interpolation
-------------

``tba_duc`` holds one HB1 and one HB2 datapath, each shared by the eight
streams. Both use the same trick for per-stream state: a shift register with
one entry per stream and tap, shifted once per step of the rotation, so the
current stream's sample k steps back sits at a fixed position and no
multiplexer is needed to read the state.

HB1
~~~

HB1 (``tba_duc_hb1``) takes one input beat every two cycles. Its history is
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

HB2 runs one step per cycle, in the order k = 8e + s over 16 cycles: stream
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
