Touba-LPHY interface specification
==================================

Touba-LPHY reads frequency-domain OFDM symbols of two LTE carriers from DDR
and sends four 122.88 Msps complex antenna streams to the DAC transport. All
logic runs on one clock, ``i_clk`` at 491.52 MHz, with one synchronous
active-low reset, ``i_rst_n``. A 30.72 Msps sample (Ts) lasts exactly 16
cycles and a 122.88 Msps sample 4 cycles.

The block has two builds. ``tba_top``, specified here, reads the grids from
DDR through its AXI4 master. ``tba_fh_top`` takes them from a fronthaul
stream instead, and the "Touba-LPHY fronthaul build interface
specification" gives what differs.

Streams are numbered s = 2a + c for antenna a (0 to 3) and carrier c (0 or 1).
Frames, symbols and cyclic prefixes follow 3GPP TS 36.211. This document gives
every rule that is visible at the ports and registers. Where two requests can
meet on one address or resource, it states the outcome or that the order is
free.

Ports
-----

============================  ====  =====  =============================================================
Port                          Dir   Width  Meaning
============================  ====  =====  =============================================================
``i_clk``                     in    1      491.52 MHz clock
``i_rst_n``                   in    1      synchronous reset, active low, also ARESETn of both AXI interfaces
``i_axil_*``, ``o_axil_*``    both         AXI4-Lite slave, 12-bit byte address, 32-bit data
``o_axi_*``, ``i_axi_*``      both         AXI4 master, 40-bit address, 128-bit data, 2-bit ID
``i_frame_pulse``             in    1      one-cycle strobe every 10 ms from the timing source
``o_dac_valid``               out   1      all four DAC ports carry a sample in this cycle
``o_dac_iq[a]``               out   32     antenna a sample, I in [15:0], Q in [31:16], s2.13
``o_irq``                     out   1      level interrupt
============================  ====  =====  =============================================================

The AXI4-Lite channels carry the usual signals (AW: valid, ready, addr, prot;
W: valid, ready, data, strb; B: valid, ready, resp; AR: valid, ready, addr,
prot; R: valid, ready, data, resp). The AXI4 master has AR (valid, ready,
addr, len, size, burst, id, cache, prot), R (valid, ready, data, resp, last,
id), AW (as AR), W (valid, ready, data, strb, last) and B (valid, ready, resp,
id). No lock, QoS, region or user signals are used.

Sample formats
--------------

Every complex sample at a port or in DDR is a 32-bit word with I in [15:0] and
Q in [31:16], each a signed 16-bit s2.13 value (8192 = 1.0). Window
coefficients and gains are unsigned u1.15 (32768 = 1.0). CFR pulse taps are
complex s1.14 (16384 = 1.0).

Time reference
--------------

The DAC port is the reference for every timing figure. Counting cycles from
the cycle ``p`` in which a locking ``i_frame_pulse`` is high:

- The first frame transmitted after the lock starts at the DAC port in cycle
  ``p + 4,915,200 - ADVANCE``. Its SFN is ``SFN_INIT``.
- Sample m (122.88 Msps, counted from that frame start) of antenna a leaves
  in cycle ``p + 4,915,200 - ADVANCE + 4 (m + d_a)``, where d_a is the
  antenna's delay register in samples. Frame f later starts 4,915,200 f cycles
  later.
- A symbol that starts t Ts after its frame start therefore has its first
  sample (the first sample of its cyclic prefix) at the DAC port of antenna a
  in cycle ``p + 4,915,200 (f + 1) - ADVANCE + 16 t + 4 d_a`` for frame f
  after the lock frame (f = 0 is the first one transmitted). The Ts offsets
  t of the symbols follow TS 36.211: a subframe is 30,720 Ts; a normal-CP
  subframe has 14 symbols with CP 160 Ts for symbols 0 and 7 and 144 Ts for
  the others; an extended-CP subframe has 12 symbols with CP 512 Ts; a symbol
  is its CP plus 2048 Ts.
- ``o_dac_valid`` is high in the cycles ``p + 4,915,200 - ADVANCE + 4 k``
  (integer k, negative before the first frame) from the first of them at or
  after ``p + 363`` while the block stays locked. All four ports are valid
  together.
  Samples outside every transmitted symbol are exactly zero.

ADVANCE ranges from 0 to ADVANCE_MAX = 4,915,200 - LOOKAHEAD - L_OUT - 32,
so the first frame may start as early as 66,077 cycles after the lock. The 32
cycles leave room for the commit and the first record after the lock cycle. Inside
the block, output time runs L_OUT cycles ahead of DAC time and record time
LOOKAHEAD = 65,536 cycles ahead of output time.

============  =========  ====================================================
Constant      Cycles     Meaning
============  =========  ====================================================
LOOKAHEAD     65,536     record time minus output time
L_OUT         509        output time to DAC time, fixed design constant
GRID_LEAD     21,504     grid deadline before the symbol's output start T
START_LEAD    4,384      last IFFT start before T
DESC_LEAD     register   descriptor deadline before the grid deadline
============  =========  ====================================================

L_OUT is the sum of the back end's fixed latencies (3 + 150 for
interpolation + 16 for the mixer + 338 for peak cancellation + 2 for the DAC
ports), so ADVANCE_MAX is 4,849,123. DAC samples are predicted from the pulse
alone, but the deadlines of the job scheduling are counted in output time, so
a symbol that starts at the DAC port in cycle D has its output start
T = D - 509 (antenna delay not included).

.. include:: interface/timing.rst

Registers
---------

.. include:: interface/registers.rst

.. include:: interface/dma.rst

.. include:: interface/grid.rst

.. include:: interface/sched.rst

.. include:: interface/fft.rst

.. include:: interface/cpw.rst

.. include:: interface/duc.rst

.. include:: interface/mix.rst

.. include:: interface/cfr.rst

.. include:: interface/dac.rst

Accuracy
--------

With both CFR stages bypassed, every DAC sample is compared with a
double-precision model of the same chain fed the same decoded grids (IFFT
scaled by 2^-S, CP, window, interpolation, NCO, gain, carrier sum and
delay, with no rounding anywhere). The error of a sample is the complex
difference at the port, in s2.13 LSB. A stream symbol at an antenna covers
the port samples of its gate, from its first CP sample at that antenna for
4 ``gate_len`` samples.

===============================  ==========================================  ============
Figure                           Applies to                                  Limit
===============================  ==========================================  ============
sample error                     magnitude of the error of every sample      9.5 LSB
symbol error power               mean of abs(error)^2 over the samples of    4.1 LSB^2
                                 one stream symbol at one antenna, for
                                 symbols of 64 samples or more
capture SNR                      reference energy over error energy of one   60 dB
                                 antenna over all its gated samples
===============================  ==========================================  ============

The symbol limit sets a floor for each symbol's SNR of
10 log10(P / 4.1 LSB^2), where P is the mean reference power over the
symbol's samples. A 100-RB carrier whose grid has an rms of 4096 gives
2,217 LSB rms at the port with gain 1.0, and a floor of 60.8 dB, or 63.8 dB
with both such carriers on the antenna. The sample bound holds while no
stage saturates and the magnitudes of the two carriers at a sample add up to
at most 32,768 LSB.

Both limits come from the error budget of the stages, per I or Q component:

- IFFT: 0.216 LSB^2 for the worst shift schedule (0x2AD), 0.094 from the
  output rounding and 0.122 from the stage and twiddle roundings carried
  through the later stages.
- Window: 1/12 LSB^2 per rounding, counted twice for every sample.
- Interpolation: the IFFT and window errors pass with a power gain of at
  most 1.0 (output phase 0), and the filter roundings add 1/12 LSB^2.
- Mixer: 1/12 LSB^2 from the final rounding and a mean of -1/32 LSB per
  carrier from the 2^-17 truncation. The NCO and the s1.14 twiddles add
  errors proportional to the signal, 84 dB below it.

With two carriers at gain 1.0 this is 1.02 LSB^2 per component, or
2.05 LSB^2 for the complex error. The symbol limit allows 3 dB above that
for the spread of a mean over as few as 64 samples. The sample bound is the
radius that a circular Gaussian error of that power exceeds with a
probability of 10^-12 (7.5 LSB), plus the mixer's proportional error at
32,768 LSB (1.9 LSB). ``dv/model/error_budget.py`` repeats the computation.

Errors
------

No error ever sends stale data. Every error case ends in exact zeros for the
samples concerned and a counter increment.

==========================================  ==================================================  =====================
Case                                        Result                                              Counter
==========================================  ==================================================  =====================
no matching descriptor visible at the       zero symbol on all four antennas of the carrier     missing descriptor
descriptor deadline
descriptor made visible after its deadline  discarded with status late, symbol already zero     late descriptor
descriptor invalid                          status invalid, zero symbol on the carrier          invalid descriptor
grid incomplete at the grid deadline        zero symbol on that antenna, later beats dropped    grid late
AXI read error on grid data                 zero symbol on that antenna                         bus error
AXI read error on a descriptor              zero symbol on the carrier                          bus error
AXI write error on a status write           none                                                bus error
job not started at its start deadline       zero symbol on that stream                          late symbol
symbol not handed to the CP unit in time    zero symbol on that stream                          late symbol
saturation in a stage                       the value saturates                                 that stage's counter
==========================================  ==================================================  =====================

A zero symbol is transmitted: its gate is open, its samples are exact zeros,
and it overlaps with its neighbours through the window like any symbol.

Reset, relock and abort
-----------------------

``i_rst_n`` resets the whole block and is also ARESETn of the AXI4-Lite slave
and the AXI4 master. The interconnect and the DDR slave are reset with the
block, so no response from before a reset can arrive after it. While
``i_rst_n`` is low no port accepts or issues a transfer: every ready and valid
output is low. After reset the registers hold their reset values, the timer is
unlocked, ``o_dac_valid`` is low, and the first ``i_frame_pulse`` locks it. An
access in the first cycle after reset is served normally.

A relock command stops new symbols at once, drops every pending symbol, lets
reads in flight finish with their data dropped, frees every page and slot, and
stops the DAC port (``o_dac_valid`` low for at least four cycles). Samples
of the old stream that left the CP unit before the relock in cycle r still
drain to the DAC port in the old cadence, the last one by r + 2 + L_OUT +
4 x 63. ``o_dac_valid`` then stays low until the next lock, which comes no
earlier than FLUSH_DRAIN cycles after the relock, so no sample of the old
stream reaches the port after it. The block locks at the next frame pulse
exactly as after reset. The valid cadence restarts in the phase of the new
pulse.

A ring abort stops new reads for that carrier, lets its reads in flight
finish with their data dropped, turns the carrier's pending symbols into zero
symbols without error counts, and writes status aborted to the descriptors it
had fetched. The ring then stays idle until software enables it again.
Clearing the enable of a running ring stops it in the same way. An abort pulse
on an idle or aborting ring stops nothing: its open symbols stay open and are
served normally if the ring runs again before their deadlines. The other
carrier is not affected.
