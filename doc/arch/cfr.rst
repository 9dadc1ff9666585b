Peak cancellation
-----------------

``tba_cfr`` holds the shared pulse table copy, two ``tba_cfr_stage``
instances and the event merge. A stage is a fixed pipeline of 169 cycles in
which the peak search and the pulse arithmetic run beside a delayed copy of
the samples.

========  ========================================================================
Cycle     Step
========  ========================================================================
0 to 3    I^2 + Q^2
7         peak decision for the sample before, when its successor arrives
0 to 29   CORDIC: fold to the right half plane, 12 vectoring steps, excess
          K abs(x) - K A, times 1/K^2, 12 rotation steps back through the stored
          directions, unfold
32        allocation: lowest free generator of the antenna, or skip
160       generator step of the sample 32 steps behind the allocation
161, 162  tap lookup, split into two eight-way selections
163, 164  complex products of the four generators
165, 166  per-generator sums and pair sums
167, 168  total and rounding to s2.13
168       subtract from the delayed sample and saturate into the output register
========  ========================================================================

Allocation and the generator step see the same antenna in the same cycle
(an assertion checks it), so one antenna's four generators are read and
written once per cycle. A generator is a 1-bit active flag, an 8-bit signed
tap counter and the 20-bit complex coefficient. It is started with a
negative count so that tap h reaches the peak's sample 32 steps later, and
it steps in the slots of either the allocation or the generator stage, so
pulses keep their place when a stream starts or drains. The CORDIC never
forms an angle: the 12 vectoring directions are kept and replayed on the
excess, which costs 12 bits per stage of the pipeline instead of an arctangent
table.

Storage per stage
~~~~~~~~~~~~~~~~~

==========================  ===========  =====================================
Store                       Bits         Kept in
==========================  ===========  =====================================
sample delay, 167 cycles    83 x 64      ``tba_delay_line``, one 128 x 64 macro
flag delay, 159 cycles      159 x 6      ``tba_delay_line`` flops
generators                  16 x 49      flops
==========================  ===========  =====================================

The pulse table copy (64 x 32 bits plus the length) is shared by both
stages. Each stage selects four taps per cycle from it.

The flag delay line carries valid, antenna, gate, marker and the bypass bit
chosen at the stage input. Its flops are not reset, so the output counts as
valid only once the line has filled after reset.

Verification
~~~~~~~~~~~~

``dv/unit/cfr/tb_cfr.sv`` has three kinds of test.

- ``cfr_bypass``: both stages bypassed, every sample and flag must come out
  unchanged after exactly CFR_LAT cycles.
- ``cfr_directed_*``, ``cfr_relock_*``, ``cfr_thresh_change_*``,
  ``cfr_bypass_change`` and ``cfr_saturation_*``: isolated spikes above a
  quiet floor, with plateaus, values one below the threshold, spikes 2 to 8
  samples apart, and spacings of exactly the generator busy span and one
  less. A model applies the peak rule, the lowest-free-generator rule and
  the busy span, counts skips and adds the pulses in real arithmetic. The
  skip count must match exactly and every sample must lie within 1 LSB plus
  1.5 LSB and 0.2 % of the excess for each pulse present. Pulse lengths 1, 2,
  17, 21, 33, 40, 63 and 64 are run on either stage, with a relock in
  mid-stream and peaks within the first 32 samples of a stream. The change
  tests switch the threshold or the bypass at a frame marker, and the
  saturation tests load a pulse with large side taps so that ``sat_cfr`` is
  checked against the model.
- ``cfr_ofdm*``: OFDM-like input as described in the interface notes, with
  PAPR and added EVM per carrier measured in the testbench and compared
  with the targets.
