Register file
-------------

``tba_regs`` holds the configuration in flops. It is split into four
modules that share the word types and address helpers of ``tba_regs_pkg``,
and the ingress of each build adds its own page unit behind a page port:

==================  =========================================================
Module              Contents
==================  =========================================================
``tba_regs``        shadow and frame banks (``cfg_t``), commands, the global
                    and carrier read group, meters, the page port, instances
``tba_regs_axil``   AW, W and B holding registers and readies, the
                    three-cycle read pipeline
``tba_regs_cnt``    the downlink's interrupt sources around ``tba_cnt_bank``
``tba_cnt_bank``    event counters, interrupt status and enable, ``o_irq``,
                    shared with the receive register file
``tba_regs_tbl``    window and pulse tables, their read group, the table load
``tba_dma_regs``    the DMA build's page unit: the ring registers and the
                    ring-idle set bits, in ``tba_top`` beside ``tba_dma``
==================  =========================================================

The channel module presents one decoded write (fire, word address, data and
strobes) to the other three and to the page unit, and each returns whether
the address is its own. The OR of the four is the OKAY or SLVERR of the
response. Reads work the same way: every module drives a read group that is
0 without a hit, and the channel module registers the OR of the groups.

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
- Commands are registered pulses built from the write decode. The relock
  and meter clear outputs, and the abort and doorbell outputs of
  ``tba_dma_regs``, are high in the update cycle.

Read path
~~~~~~~~~

The read takes three cycles, so the wide multiplexer is split. In the first
cycle after the AR handshake five groups (global and carrier registers;
interrupt registers and counters; window and pulse tables, 192 words;
meters; the ingress page) work in parallel and their OR is registered as one
word with a hit flag. The next cycle registers the data and response.

Ingress page
~~~~~~~~~~~~

The words 0x100 to 0x17F belong to the ingress. ``tba_regs`` decodes only
the page itself (the address with its low seven bits masked) and passes the
write and the registered read address to the build's page unit through the
page port. In the DMA build the unit is ``tba_dma_regs``, which holds the
ring registers that used to sit in ``tba_regs`` and behaves as they did to
the cycle. In the fronthaul build it is ``tba_fh_regs``. The port has these
rules:

- ``o_page_wr_fire`` is the write fire for a page address only. The unit's
  ``i_page_wr_ok`` is combinational and counts only for a page address, so a
  word of the page that the unit does not claim answers SLVERR.
- ``i_page_rd_hit`` and ``i_page_rd_data`` are combinational from
  ``o_page_rd_addr`` and join the OR of the read groups in the same cycle, so
  the unit's read path lands in the channel module's first read register.
- ``i_page_rd_data`` is 0 without a hit, because it is ORed into the read
  word unmasked. The hit counts only for a page address.
- ``i_page_irq`` carries two set bits, which set IRQ_STATUS bits 15 and 16
  like any other source. ``tba_dma_regs`` raises them when a ring's state
  goes from ABORTING to IDLE, compared with a registered copy of the state as
  before the move, and ``tba_fh_regs`` from its FH_MISSING and FH_OVERFLOW
  events.

Assertions in ``tba_regs`` check that a page unit never claims a write or a
read outside the page and never drives data without a hit, and both page
units check the last rule themselves.

``ID`` bits [7:0] come from the parameter ``INGRESS_ID`` of ``tba_regs``,
which ``tba_dl_core`` passes on from its own: 0x31 in the DMA build and 0x46
in the fronthaul build. Bits [31:8] are those of ``BLOCK_ID``.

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
``tba_regs``           about 480    2 x 400 for the banks, commands
``tba_regs_axil``      about 180    AXI channels and the read pipeline
``tba_regs_cnt``       about 60     the interrupt sources
``tba_cnt_bank``       about 140    13 x 32 counters, increments, interrupt state
``tba_regs_tbl``       about 170    4,096 for the tables, 50 for the load
``tba_dma_regs``       about 160    120 for both rings' settings, tails and
                                    commands, and the registered state
=====================  ===========  ============================================

Synthesis counts 5,656 flops in ``tba_regs`` and 120 in ``tba_dma_regs``
(``make synth-tba_regs``, ``make synth-tba_dma_regs``).
Before the ring registers moved out, ``tba_regs`` held 5,776, and 9,821 when
the frame bank held a second copy of the tables.
