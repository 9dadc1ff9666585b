Register file
-------------

``tba_regs`` holds the configuration in flops. It is split into four
modules that share the word types and address helpers of ``tba_regs_pkg``:

==================  =========================================================
Module              Contents
==================  =========================================================
``tba_regs``        shadow and frame banks (``cfg_t``), commands, rings, the
                    global, carrier and ring read group, meters, instances
``tba_regs_axil``   AW, W and B holding registers and readies, the
                    three-cycle read pipeline
``tba_regs_cnt``    the downlink's interrupt sources around ``tba_cnt_bank``
``tba_cnt_bank``    event counters, interrupt status and enable, ``o_irq``,
                    shared with the receive register file
``tba_regs_tbl``    window and pulse tables, their read group, the table load
==================  =========================================================

The channel module presents one decoded write (fire, word address, data and
strobes) to the other three, and each returns whether the address is its own.
The OR of the three is the OKAY or SLVERR of the response. Reads work the same
way: every module drives a read group that is 0 without a hit, and the channel
module registers the OR of the groups.

Write path
~~~~~~~~~~

- AW and W each have a holding register and a registered ready. The write
  fires in the cycle that completes the second handshake, using the held or
  the live address and data, so the register and ``BVALID`` change at the
  same edge. The address decode and byte merge sit in that one cycle.
- The readies are recomputed every cycle from the next state (a channel
  holds a transfer, or a response is pending) and are ANDed with ``i_rst_n``
  at the port, as are ``BVALID`` and ``RVALID``, so nothing is accepted or
  offered in any reset cycle.
- ``i_wr_hold`` from the table module keeps a complete write in the holding
  registers instead of firing it. The readies are already low then, because
  each channel holds a transfer.
- Commands are registered pulses built from the write decode. The relock,
  abort, doorbell and meter clear outputs are high in the update cycle.

Read path
~~~~~~~~~

The read takes three cycles, so the wide multiplexer is split. In the first
cycle after the AR handshake four groups (global, carrier and ring registers;
interrupt registers and counters; window and pulse tables, 192 words; meters)
work in parallel and their OR is registered as one word with a hit flag. The
next cycle registers the data and response.

Commit and table load
~~~~~~~~~~~~~~~~~~~~~

A commit copies the shadow ``cfg_t`` into the frame bank in one cycle, and the
frame bank drives ``o_cfg``. The window and pulse tables (2 x 64 x 16 and
64 x 32 bits) exist only once, as the software-visible shadow in
``tba_regs_tbl``. The commit starts a sequencer (busy flag, table id, tap)
that reads one word per cycle from the shadow and registers it onto
``o_tbl_wr``, WIN0, WIN1 and then PULSE, 192 cycles in all.

The tables must not change while they are read, so the table module raises
the write hold for any table address from the commit cycle until the
sequencer goes idle. We chose to hold the write rather than keep a second
copy, because a copy would give back the 4,096 flops that the load saves.
Table writes are rare, and a hold of at most 193 cycles (0.4 us) is short
next to the 10 ms between commits. Other writes are never held themselves,
but writes are served one at a time, so a doorbell or ring command issued
right behind a held table write waits with it, up to about 194 cycles.
Software that writes the next frame's tables from the commit interrupt
should ring time-critical doorbells first. A commit during a load
restarts the sequencer, and reset clears it together with ``o_tbl_wr``.

Events and counters
~~~~~~~~~~~~~~~~~~~

The nine ``evt_t`` inputs are summed per bit into a 4-bit increment and ORed
into an any-flag in one stage. The next stage adds the increment to the
counter with a carry-out that saturates it. A clear loads the increment
instead. The counter width is the parameter ``COUNTER_W`` (32 in the design);
the unit test also builds a 6-bit copy to reach saturation. The any-flags set
``IRQ_STATUS``, and ``o_irq`` is registered from status and enable.

Size
~~~~

=====================  ===========  ============================================
Module                 Logic lines  Flops
=====================  ===========  ============================================
``tba_regs``           about 550    2 x 400 for the banks, rings, commands
``tba_regs_axil``      about 180    AXI channels and the read pipeline
``tba_regs_cnt``       about 150    13 x 32 counters, increments, interrupt state
``tba_regs_tbl``       about 170    4,096 for the tables, 50 for the load
=====================  ===========  ============================================

Synthesis counts 5,776 flops in the unit, against 9,821 when the frame bank
held a second copy of the tables.
