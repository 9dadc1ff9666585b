DAC ports
---------

``tba_dac`` keeps the samples of antennas 0 to 2 in registers until antenna 3
of the same sample arrives, moves all four into a stage register, and drives
the ports from a second register that forces zero where the gate is closed.
A word is released only when the four antennas came in four consecutive
cycles, which is how a drained or restarted stream drops the valid cadence.

The meters sit in ``tba_meter``, which the receive block's ADC port also
uses. Here one instance runs one antenna per cycle in a four-stage pipeline: gating and
the absolute values, the two multiply stages of I^2 and Q^2 (the clip
compare sits beside them), the sum, and the accumulate stage. The
accumulate stage holds per antenna a 48-bit sum, a 17-bit sample count, the
latched power, the peak and the clip count, all in flops.

Assertions check the slot spacing (never two words closer than four cycles),
that a running stream never misses a slot, the antenna order at the input,
exact zeros for closed gates at the port, that the power sum never carries
out of 48 bits and that the window count never passes its length.

Verification
~~~~~~~~~~~~

``dv/unit/dac/tb_dac.sv`` checks every port cycle and every meter register
in every cycle against a model written from the interface notes, with random
gates, full-scale and small samples, random clip levels (zero included),
random window lengths (above 16 included), frame markers and random clears.

============  ================================================================
Test          What it shows
============  ================================================================
dac_random    20,000 samples, about 15,000 windows
dac_gaps      drains, partial groups of one to three antennas, restarts in a
              new phase
dac_window16  windows of 2^16 samples at full scale, no wrap
============  ================================================================
