Fronthaul page
--------------

``tba_fh_regs`` is the page unit of the fronthaul build. It sits behind the
core register file's page port and holds the words 0x100 to 0x17F: the
intake settings, the eAxC table, FH_STATUS and the 14 counters. Synthesis
counts 710 flops, 448 of them the counters (``make synth-tba_fh_regs``).

Page port
~~~~~~~~~

The unit keeps to the rules of the page port, given under "Ingress page" in
"Touba-LPHY architecture":

- Write claim and read hit are decoded from the address alone, with no
  register, and the read word is zero without a hit. The read address is the
  core's registered AR address, and the word enters the core's read register
  in the same cycle.
- A write to FH_STATUS, to 0x11C or to 0x178 and 0x17C is not claimed, so
  the core answers SLVERR. A write of 0 to a counter word is claimed and does
  nothing.
- The two interrupt set bits are registered pulses, bit 0 from an
  FH_MISSING event and bit 1 from an FH_OVERFLOW event. They are taken from
  the increment stage of the counters, so they come two cycles after the
  event. The core sets IRQ_STATUS bits 15 and 16 with them.

The read runs from the core's address register through the page decode, the
unit's select and the core's OR of the groups into the core's first read
register, all in one cycle. The words are therefore picked by their index,
bits [6:2] of the address: index 16 and up selects a counter (16 words, the
last two empty and without a hit), index 8 to 15 an eAxC entry, and the
first eight go through a small case. The read is one 32-way select behind
the page decode. In synthesis of the unit alone the latest path is the
counters' 32-bit add, not the read.

Settings
~~~~~~~~

The settings have no shadow. ``o_fh_cfg`` comes straight from the
registers, and the parser copies it at each frame's first beat, which is
where the rule "taken by a frame at its first beat" is kept. A write to an
eAxC entry gives a one-cycle pulse on ``o_eaxc_wr`` for its stream, from a
register, so the pulse comes in the cycle the entry's new value is in force
and the parser's sequence expectation for that stream clears against the new
entry. FH_STATUS bit 0 is ENABLE ANDed with the stream FIFO's run flag.

Counters
~~~~~~~~

Two sources report events, the parser and the symbol unit, each with one bit
per counter and cycle. The first stage sums the two bits of every counter
into a 2-bit increment, and the second adds it with a carry-out that
saturates the counter at 2^32 - 1. A clear loads the increment instead of
zero, so a count and a clear in the same cycle leave 1, as in the event
counters of the core. An event in cycle n shows in its counter from cycle
n + 2.
