Peak cancellation
-----------------

``tba_cfr`` holds the two pulse banks, two ``tba_cfr_stage`` instances and
the event merge. A stage is a fixed pipeline of 169 cycles in
which the peak search and the pulse arithmetic run beside a delayed copy of
the samples.

========  ========================================================================
Cycle     Step
========  ========================================================================
0 to 5    I^2 + Q^2 from byte-wide partial products
9         peak decision for the sample before, when its successor arrives
0 to 29   CORDIC: fold to the right half plane, 12 vectoring steps, excess
          K abs(x) - K A, times 1/K^2, 12 rotation steps back through the stored
          directions, unfold
32        allocation: lowest free generator of the antenna, or skip
160       generator step of the sample 32 steps behind the allocation
161, 162  tap lookup, split into two eight-way selections
163       partial products of the four generators (halves of the
          cancellation value times the bytes of the tap)
164-168   complex products, per-generator sums, pair sums, total and rounding
          to s2.13, each sum in a low 16-bit part one cycle ahead of its high
          part
168       subtract from the delayed sample and saturate into the output register
========  ========================================================================

The threshold enters the pipeline twice: A^2 is formed from a copy read at
cycle 1 for the peak test at cycle 5, and K A from a copy read at cycle 11
for the CORDIC excess at cycle 13.

Allocation and the generator step see the same antenna in the same cycle
(an assertion checks it), so one antenna's four generators are read and
written once per cycle. A generator is a 1-bit active flag, an 8-bit signed
tap counter and the 20-bit complex coefficient. It also keeps the bank of its
peak, which gives the tap table and the last tap. It is started with a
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
generators                  16 x 50      flops
setting slots               4 x 37       flops
==========================  ===========  =====================================

The two pulse banks (2 x 64 x 32 bits, 2 x 6 bits of length and a loaded
flag each) are shared by both stages.

Frame settings
~~~~~~~~~~~~~~

Reset, lock and the table record are registered on entry to the unit, so
that few flip-flops see those ports. The table record writes the bank that
is not the latest, tap by tap, one cycle after the tap is on the port, and
the last tap stores the clamped length (as the last tap index, 6 bits) and
makes the bank the latest. The banks are plain flops without reset, because
both stages read four taps each per cycle. A per-bank loaded flag (reset)
forces the taps of a bank that has never been written to zero, and the tap
register is also zeroed for an idle generator, so no unwritten word ever
reaches a product.

Each stage keeps two setting slots per antenna (threshold and bank) and a
current-slot bit. A marker at the stage input writes the other slot and
flips the bit, and every sample carries its slot index in the tag pipeline.
The threshold is read at cycles 1 and 11 and the bank at allocation, so a
sample sees one set of settings wherever it is in the pipeline. The old slot
stays valid for the samples of the previous frame still in flight, which
works because an antenna's markers are a frame apart. Bypass is chosen once
at the input and travels with the sample in the tags and the flag delay
line. A lock clears the
per-antenna seen flags, and until the next marker every sample rewrites the
current slot with the live values.

Note that before the first marker a commit can land between the two reads
of the threshold for one sample. That sample then gets its peak decision
and its excess from different thresholds. After a lock the streams carry no
frame until the first marker, so we accept it.

Before and after the per-antenna switch, synthesis of ``tba_cfr`` at the
slow corner gives:

===========================  =========  =========
Figure                       Before     After
===========================  =========  =========
Flip-flops                   17,031     18,927
Cells                        76,591     89,964
===========================  =========  =========

The 1,896 added flip-flops are the second bank (2,048 bits) less what the
slots save over the old per-antenna copies of A^2 and K A. The register
file no longer keeps its committed 2,048-bit table, so the design as a whole
does not grow. Most of the added cells are the second bank's write enables
and the wider tap selection.

The flag delay line carries valid, antenna, gate, marker and the bypass bit
chosen at the stage input. Its flops are not reset, so the output counts as
valid only once the line has filled after reset.

Verification
~~~~~~~~~~~~

``dv/unit/cfr/tb_cfr.sv`` has four kinds of test. The pulse is always
loaded through the table record, with the two window tables in front of it.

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
- ``cfr_switch_*``, ``cfr_thresh_change_offsets_s1``,
  ``cfr_bypass_change_offsets`` and ``cfr_reload_*``: the four antennas'
  markers at offsets of 0, 63, 21 and 42 samples. The switch runs change
  threshold, pulse length and table (a different length, turned by a quarter
  turn) with a commit and a full table load 100 samples before the second
  marker. Peaks sit 4 and 1 samples before and 1 and 5 samples after each
  antenna's marker, the outer ones between the old and the new threshold.
  The reload runs load new settings while the stream is stopped for a
  relock, so the samples after the lock must use them before any marker.
  The model takes threshold, length and table per antenna and sample and
  applies the whole pulse of a peak from its own settings. Every run also
  loads its first table before the lock.
- ``cfr_ofdm*``: OFDM-like input as described in the interface notes, with
  PAPR and added EVM per carrier measured in the testbench and compared
  with the targets.
