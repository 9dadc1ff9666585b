Register file
-------------

``tba_regs`` holds the configuration in flops: the shadow bank and the frame
bank are each one ``cfg_t`` (about 4,400 bits with both window tables and
the pulse table), and the frame bank register drives ``o_cfg`` directly. A
commit is a single-cycle copy of the whole shadow into the frame bank.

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
- Commands are registered pulses built from the write decode. The relock,
  abort, doorbell and meter clear outputs are high in the update cycle.

Read path
~~~~~~~~~

The read takes three cycles, so the wide multiplexer is split. In the first
cycle after the AR handshake four group multiplexers (global, carrier and
ring registers; window and pulse tables, 192 words; counters; meters) work in
parallel and the result is registered as one word with a hit flag. The next
cycle registers the data and response.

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

The unit is one file of about 590 lines of logic, most of it the write decode
and the read multiplexers. It holds about 9,600 flops: 2 x 4,374 for the
banks, 13 x 32 for the counters, and the rest for the immediate registers,
the interrupt state and the AXI channels.
