Touba-LPHY receive block interface specification
================================================

The receive block ``tba_rx_top`` takes four 122.88 Msps ADC streams, converts
each antenna down to both carriers, removes the cyclic prefix of every uplink
symbol, runs a forward 2048-point FFT and writes the wanted subcarriers of each
symbol, compressed or as 16-bit I and Q, into slot rings in DDR. It sits beside
the downlink block ``tba_top``, on the same clock ``i_clk`` (491.52 MHz), the
same reset ``i_rst_n`` and the same frame pulse, with its own register file,
AXI4 write master and interrupt.

Streams are numbered s = 2a + c for antenna a (0 to 3) and carrier c (0 or 1),
as in the downlink block. Frames, symbols and cyclic prefixes follow 3GPP TS
36.211. This document gives every rule visible at the ports, the registers and
in DDR. Where two requests can meet on one address or resource it states the
outcome, or that the order is free.

The block also extracts PRACH preambles of formats 0 to 4 into a PRACH ring
per carrier, as described in the PRACH section.

Ports
-----

============================  ====  =====  =============================================================
Port                          Dir   Width  Meaning
============================  ====  =====  =============================================================
``i_clk``                     in    1      491.52 MHz clock
``i_rst_n``                   in    1      synchronous reset, active low, also ARESETn of both AXI interfaces
``i_axil_*``, ``o_axil_*``    both         AXI4-Lite slave, 12-bit byte address, 32-bit data
``o_axi_aw*``, ``o_axi_w*``,  both         AXI4 write master, 40-bit address, 128-bit data, 2-bit ID
``i_axi_b*``
``i_frame_pulse``             in    1      one-cycle strobe every 10 ms from the timing source
``i_adc_valid``               in    1      all four ADC ports carry a sample in this cycle
``i_adc_iq[a]``               in    32     antenna a sample, I in [15:0], Q in [31:16], s2.13
``o_irq``                     out   1      level interrupt
============================  ====  =====  =============================================================

The AXI4-Lite channels are those of the downlink block. The write master has
AW (valid, ready, addr, len, size, burst, id, cache, prot), W (valid, ready,
data, strb, last) and B (valid, ready, resp, id). It has no read channels.
Every burst is INCR with size 16 bytes, ID 0, cache 0011 and prot 000, at
most 64 beats, and never crosses a 4 KiB boundary. Every write strobe is all
ones. At most eight bursts are in flight (address accepted, response not yet
received). W beats of a burst may be presented before its address is
accepted, in burst order, and ``o_axi_bready`` is high whenever the block is
out of reset.

Time base
---------

The ADC port is the reference for every receive figure. ``i_adc_valid`` is
expected every fourth cycle. While the block is unlocked, every valid sets the
word phase: the cycle of the valid and every fourth cycle after it are the
sample slots. From a lock on the phase is fixed (see ADC port).

A locking pulse in cycle ``p`` fixes the first uplink frame start S0, the
first sample slot at or after ``p + 4,915,200 - RX_ADVANCE``. RX_ADVANCE
(register, taken at the lock) ranges from 0 to RX_ADVANCE_MAX = 4,907,008, so
S0 is at least 8,192 cycles after the lock. Frame k after the lock starts at
``S0 + 4,915,200 k`` and has SFN ``SFN_INIT + k`` modulo 1024. Every frame
start is therefore a sample slot. Later pulses are checked: a pulse in any
cycle other than ``p + 4,915,200 j``, or a missing one, counts a pulse error
and raises its interrupt, and the timer keeps its count.

ADC sample n is the one taken in slot ``S0 + 4n`` (n may be negative). The
30.72 Msps stream sample j of every stream corresponds to ADC sample 4j, and
the frame Ts index of stream sample j is j modulo 307,200. The down-conversion
filters are centred (see DDC), so the value of stream sample j is the filtered
signal at exactly ADC sample 4j. The 4:1 decimation phase is set at the lock
from S0, so no later event moves it.

Uplink symbols
~~~~~~~~~~~~~~

A subframe is 30,720 Ts. A normal-CP subframe has 14 symbols with CP 160 Ts
for symbols 0 and 7 and 144 Ts for the others. An extended-CP subframe has 12
symbols with CP 512 Ts. A symbol is its CP plus 2048 Ts. The CP type of carrier
c in subframe sf is bit sf of the carrier's CP mask.

The TDD pattern gives each subframe a type: D (downlink, 0), S (special, 1) or
U (uplink, 2). FDD is a pattern of ten U subframes, the reset value. An
enabled carrier receives every symbol of a U subframe and the last UPPTS
symbols (0, 1 or 2) of an S subframe, counted in that subframe's symbols.
Nothing is received in a D subframe or from a disabled carrier.

For each received symbol the FFT window is the 2048 stream samples starting
FFT_ADV samples before the end of the CP, that is at Ts index
``t_sym + cp - FFT_ADV`` of the frame, where t_sym is the symbol's start and
FFT_ADV (0 to 127) is the carrier's register. A window never crosses a frame
start.

Configuration commit
~~~~~~~~~~~~~~~~~~~~

Settings are shadow registers. A write of 1 to CTRL[0] requests a commit,
which serves the next frame start in ADC time. The frame's symbols, their
windows and slots, the down-conversion frequency and gains from the first
sample of the frame, and the meters all use the bank committed for that
frame's start. The bank is copied 15 cycles ahead of the frame start
(commit cycle k), so that every unit holds it when the frame's first sample
arrives, and ``IRQ_STATUS.COMMIT`` is set 14 cycles ahead. A request
pending, and a shadow write answered, 17 or more cycles before a frame start
is served at that frame. One made in the last 16 cycles before a frame start
may take effect at that frame or at the next commit, and software that needs
a setting in a given frame writes it earlier. STATUS[1] is high from the
request until the commit, and the commit interrupt marks it. The request
stays pending across a relock and is served at the first frame start after
the new lock.

ADC port
--------

In every sample slot the four ports are taken together. A slot without
``i_adc_valid`` carries zero on all four antennas, and while the block is
locked it is a cadence error and counts once. A valid outside the slots while
locked is a cadence error too and is ignored. While unlocked the word phase
follows the valids and nothing is counted. From a lock on the cadence never
moves.

Each antenna has the meters of a DAC port: power (sum of I^2 + Q^2 over the
last complete window of 2^k samples, k from METER_CTRL), peak (largest
I^2 + Q^2 since cleared) and clip (samples with abs(I) or abs(Q) at or above
CLIP_LEVEL since cleared). They count the samples as taken, zeros included.
A sample is in the meter outputs seven cycles after the cycle in which it was
on the port. Before the first frame marker the power window uses the
METER_CTRL value of the frame bank as it is, so a window in progress takes the
value of the commit just ahead of that marker from the commit cycle k + 1 on.

DDC
---

Each antenna's samples x_a[n] are mixed down by both carriers' NCOs, filtered
by two half-band decimators and scaled by the stream's gain:

- NCO phase: phi_c[n] = 0 for every ADC sample before S0 after a lock, and
  phi_c[n + 1] = phi_c[n] + F_c(n) modulo 2^32 from n = 0 on, where F_c(n) is
  the carrier's NCO_FREQ committed for the frame that holds sample n. A
  frequency change keeps the phase continuous.
- Mix: y_s[n] = x_a[n] exp(-j 2 pi phi_c[n] / 2^32). A carrier at +f Hz from
  the centre of the ADC band has NCO_FREQ = f / 122.88 MHz x 2^32.
- Decimation: u_s[m] = sum over k of h1[k] y_s[2m - k] and
  v_s[j] = sum over k of h2[k] u_s[2j - k], with k running over the centred,
  symmetric, odd-length filters h1 and h2 listed in the DDC section of the
  unit notes (``doc/rx_interface/ddc.rst``). Both have a gain of exactly 1.0 at
  DC. This is ``resample_poly(x, 1, 2, window=h)`` applied twice to samples
  that start at an ADC index divisible by four.
- Gain: the stream sample is g_s v_s[j], g_s the stream's gain in u1.15
  (32,768 = 1.0), rounded to s2.13 and saturated.

Over each carrier's 18 MHz of RBs (plus or minus 9 MHz) the passband ripple is
at most 0.05 dB, and every frequency that folds into that band on decimation
is attenuated by at least 70 dB. Saturation anywhere in the chain counts the
DDC saturation counter.

FFT
---

For each window x[n] (n = 0 to 2047) of stream s the block computes

  X[k] = 2^-S sum over n of x[n] exp(-j pi n / 2048) exp(-j 2 pi k n / 2048)

where S is the number of set bits of the carrier's FFT_SHIFT register as
committed for the symbol's frame. The first factor removes the uplink's
half-subcarrier shift. Subcarrier i (0 to 12N - 1) of an N-RB carrier is bin
(i - 6N) modulo 2048. There is no DC gap. The bins are rounded to s2.13 and
saturate (FFT saturation counter). The rounding and the placement of the
shifts are given in the FFT section of the unit notes.

Slot format
-----------

Each symbol of a carrier that produces a slot writes one slot in the carrier's
symbol ring. A slot is a 64-byte header and four antenna blocks. Antenna a's
block starts ``64 + a x BLOCK_STRIDE`` bytes into the slot. A block holds the
carrier's N RBs in subcarrier order, RB r at byte ``r x 28`` (compressed) or
``r x 48`` (uncompressed), and is padded with zeros to a whole 16-byte beat.

- Uncompressed RB: 12 words of 32 bits, subcarrier 12r + i in word i, I in
  [15:0] and Q in [31:16], s2.13.
- Compressed RB: byte 0 is the exponent e (0 to 7). Bytes 1 to 27 hold 24
  nine-bit two's-complement mantissas, value 2i at bits [9 (2i) + 8 : 9 (2i)]
  and value 2i + 1 at bits [9 (2i + 1) + 8 : 9 (2i + 1)] of that 216-bit
  little-endian field, for the I and Q of subcarrier 12r + i. The exponent and
  mantissas follow the downlink grid store's compression rule: the smallest
  e for which every (v + 2^(e-1)) >>> e (v itself for e = 0) lies in
  [-256, 255], else e = 7 with the mantissas saturated (packer saturation
  counter). Decoding is m x 2^e.

The block's data size D is 28 N or 48 N bytes, padded to 16.

Header, sixteen little-endian 32-bit words:

=====  ==========  ===============================================================
Word   Bits        Meaning
=====  ==========  ===============================================================
0      [9:0]       SFN
0      [13:10]     subframe
0      [17:14]     symbol in the subframe (PRACH: repetition)
0      [18]        carrier
0      [19]        kind, 0 symbol, 1 PRACH
0      [20]        extended CP
1      [6:0]       RB count N (PRACH: format in [2:0])
1      [8]         compressed
2      [8a+7:8a]   status of antenna a: bit 0 lost, bit 1 saturated, bit 2 bus
                   error, all zero for good
3      [31:0]      sequence number of the slot in its ring
4      [15:0]      data bytes per antenna before padding (28 N, 48 N)
5-15               zero
=====  ==========  ===============================================================

Saturated means that a value of that antenna's own symbol saturated in the
FFT or in the packer. A saturation in one symbol never marks another. A
lost antenna's block is not written. The sequence number counts the slots
produced by the ring since reset, from 0, and is also readable as RXR_SEQ.

Rings
-----

There are four rings, r = 2 kind + c: the symbol rings of carriers 0 and 1
(r = 0, 1) and the PRACH rings (r = 2, 3). A ring has BASE (64-byte aligned),
SLOTS (2 to 1,024), SLOT_STRIDE and BLOCK_STRIDE (bytes, multiples of 64, up to
1,048,512), a producer index PROD and a consumer index CONS (0 to SLOTS - 1).
Slot i lies at ``BASE + i x SLOT_STRIDE``. Software owns the slots from CONS
up to PROD - 1 (modulo SLOTS). The ring is full when (PROD + 1) modulo SLOTS
equals CONS, so it holds at most SLOTS - 1 unread slots.

When the first antenna block of a symbol reaches the write master, the ring's
slot starts and these checks are made, in this order:

1. The ring is not running: no slot, no counter.
2. The ring is full: no slot on any antenna, ring-full counter, interrupt.
3. ``D > BLOCK_STRIDE`` or ``64 + 3 x BLOCK_STRIDE + D > SLOT_STRIDE``: no
   slot, slot-size counter, interrupt. Strides of at least 4,800 and 19,264
   bytes hold every symbol setting (3,392 and 13,632 every PRACH format).

A slot that passes is written at slot PROD: the data of every antenna that is
not lost, then, once every data burst of the slot has its response, the
header. PROD advances by one (modulo SLOTS) and the sequence number by one in
the cycle after the header's OKAY response, so software never sees a partly
written slot. A write of CONS in the cycle in which PROD advances or a slot
starts is taken, and the full check of a slot start uses CONS as it stands in
that cycle. The order of a CONS write and a full check in the same cycle is
free.

A data burst answered SLVERR or DECERR gives that antenna the bus-error status
and counts a bus error. The slot still completes. An error answer to a header
write leaves PROD and the sequence number unchanged, puts the slot index into
RXR_ERR_SLOT, sets the ring to ERROR, counts a bus error and raises its
interrupt. A ring in ERROR writes nothing until software restarts it.

Ring control: a write of RXR_CTRL with bit 0 set starts a STOPPED or ERROR
ring (RUNNING) at its current PROD. A write with bit 0 clear stops a RUNNING
ring: a slot in progress (started, header response not yet received) completes
and publishes as usual, the ring is STOPPING meanwhile, and then STOPPED.
RUN written while the ring is STOPPING takes effect once the slot in progress
is published, and the ring then reads RUNNING. A
write with bit 1 set to a STOPPED or ERROR ring clears PROD, CONS and
RXR_ERR_SLOT (the sequence number keeps counting). BASE, SLOTS and the strides
are written only while the ring is STOPPED or in ERROR; a write in another
state is ignored. PROD is read-only. CONS can be written at any time.

Interrupts of a slot: the slot of the last received symbol of a subframe
raises the subframe interrupt of its carrier when PROD advances. A PRACH slot
raises the PRACH interrupt.

Errors
------

=================================================  =========================================================  =====================
Case                                               Result                                                     Counter
=================================================  =========================================================  =====================
ring full at a slot start                          no write for that slot on any antenna, interrupt           ring full
slot data larger than its block or slot stride     no write for that slot, interrupt                          slot size
no free page when a window needs one               the window is dropped and its pages freed; the slot is     overrun
                                                   written with that antenna lost and its block not written
no room in the job queue when a symbol's windows   the symbol is not received on any antenna of the           overrun
open (long write stall)                            carrier, no slot, one count per antenna
AXI write error on data                            slot completed, that antenna's status bus error            bus error
AXI write error on a header                        PROD not advanced, ring ERROR, RXR_ERR_SLOT set            bus error
no free page when a PRACH capture needs one        the capture of that stream is dropped; the PRACH slot is   overrun
                                                   written with that antenna lost
no room in the PRACH job queue when a              the repetition is not captured on any antenna of the       overrun
repetition starts (long write stall)               carrier, no PRACH slot, one count per antenna
PRACH occasion while the carrier's previous one    the occasion is skipped                                    PRACH skip
runs
ADC cadence broken                                 zero sample in its slot                                    cadence
frame pulse off its count or missing               count kept                                                 pulse error
saturation in the DDC, PRACH, FFT or packer         the value saturates                                        that stage's counter
=================================================  =========================================================  =====================

Counters are 32 bits, saturate and never wrap, and clear on a write of 1.

Flush and reset
---------------

A relock command (CTRL[1]) flushes the block. Records stop, every open window
is closed and its pages freed, queued jobs are dropped with their pages, a job
running in the FFT finishes and its pages free, and the write master lets its
bursts in flight finish but starts no header for a slot whose data is not
complete, and discards every block that reaches it while the flush lasts.
PROD, CONS and the sequence numbers keep their values. STATUS[2] is high while
the flush lasts, and the block locks again at the first pulse after the flush
and at least RX_FLUSH_DRAIN = 1,024 cycles after the relock.

``i_rst_n`` resets the whole block and is ARESETn of both AXI interfaces. The
interconnect and the DDR slave are reset with the block, so no response from
before a reset arrives after it. While ``i_rst_n`` is low no port accepts or
issues a transfer: every ready and valid output is low, and the ADC ports are
ignored. After reset the registers hold their reset values, every ring is
STOPPED with PROD and CONS zero, the timer is unlocked, and an access in the
first cycle after reset is served normally.

PRACH
-----

Each carrier has one PRACH configuration (PRACH_CTRL: enable, format 0 to 4,
even frames only, subframe mask; PRACH_NCO; PRACH_SHIFT), committed with the
other settings. An occasion keeps the settings in force when it starts until
its last repetition ends, whatever a later commit changes. The PRACH section
of the unit notes gives the occasion timing, the PRACH NCO, the decimation
filters and the capture. The slots of a carrier's occasions go to its PRACH
ring (r = 2 + c) with the header and ring rules above: the header's kind is
1, word 1 holds the format, word 0 the repetition in the symbol field, and
each antenna block holds the bins -419 to 419 (format 4: -69 to 69) as 16-bit
I and Q words (I in [15:0]) in that order, 839 or 139 words. The bins are

  P[k] = 2^-S sum over m of p[m] exp(-j 2 pi k m / 1024)

for the 1,024 captured samples p[m] of the repetition, with S the number of
set bits of the occasion's PRACH_SHIFT. They saturate in s2.13 like the
symbol bins.

.. include:: rx_interface/registers.rst

.. include:: rx_interface/ddc.rst

.. include:: rx_interface/fft.rst

.. include:: rx_interface/pool.rst

.. include:: rx_interface/prach.rst

.. include:: rx_interface/accuracy.rst
