PRB writer
----------

``tba_fh_prb`` turns each PRB item of the parser into three grid beats for
the grid store's write port, once ``tba_fh_sym`` has allowed the write. It
has two stages, so the claim of the next PRB overlaps the beats of the
current one.

- The claim stage holds one item (401 bits, the 384 data bits among them)
  and shows its claim (kind, stream, RB, good) to ``tba_fh_sym`` until the
  answer. A granted PRB moves on when the write stage is free, or waits
  there marked granted. A refused PRB is dropped in the answer cycle.
- The write stage holds the slot, the RB, a beat count and the expanded RB
  as three 128-bit lanes of four REs, RE r in bits [32r+31:32r] with I low.
  It sends lane 0, 1 and 2 as beats 0, 1 and 2 with valid and ready toward
  the grid store.

The expansion runs between the two stages, in the cycle of the move. For a
BFP PRB each of the 24 mantissas is taken from its fixed bit position (bit 7
of byte 0 first), sign-extended to 16 bits and shifted left by the exponent,
which the parser has already checked to be at most 7, so the value is exact.
A 16-bit PRB is only a byte swap. The expansion has its cycle to itself,
between the claim stage's item and the lane registers. The claim answer
reaches the write stage in its own cycle: a grant moves the PRB into the
lane registers at once when the write stage is free, and that path, from
``i_claim_write`` to the load of the 384 lane flops, is the latest one of the
unit in synthesis. The unit holds 799 flops, almost all of them the claim
stage's item and the lanes (``make synth-tba_fh_prb``).

Handshakes
~~~~~~~~~~

=================  ====================================================================
Signal             Rule
=================  ====================================================================
``o_prb_ready``    high when the claim stage is empty, or its item leaves in this cycle
                   with the write stage free: a granted PRB moving on, or this cycle's
                   claim answer. It follows ``i_claim_ready`` but not
                   ``i_claim_write``, and so the next item enters in the answer
                   cycle. ``tba_fh_sym`` answers two cycles after a claim shows, so
                   claims follow each other every three cycles, one PRB per three
                   cycles.
``o_claim_valid``  a claim (PRB or END) as soon as the item is held
``i_claim_write``  with ``i_claim_ready``: write the PRB; without it the PRB is dropped
``o_wr_pend``      the write stage holds beats, or a granted PRB waits for it
``o_grid_wvalid``  a beat of a granted PRB, stable until the grid store takes it
``i_flush``        empties both stages and withdraws a claim on the port; no item is
                   taken in the flush cycle
=================  ====================================================================

The END is claimed while the beats of the frame's last PRB may still be
written. The symbol unit waits for ``o_wr_pend`` to fall before it sends any
grid done, of a completed or of a sealed symbol, so the grid store has every
beat of a slot before its job may start. ``o_busy`` is
high while either stage holds anything.

Rate
~~~~

``tba_fh_sym`` answers a claim two cycles after it first shows. The claim
shows in the cycle its item is loaded, the answer and the move come two
cycles later, and the stage takes the next item at the end of the cycle
after that, so in a run of PRBs the claim stage turns over every four
cycles. The write stage then sends three beats and idles for one cycle, and
a one-cycle stall of the grid store falls into that idle cycle and costs
nothing. A run of BFP PRBs is therefore written at one PRB per four cycles,
and the core side takes the 3.5 FIFO entries of each PRB in four cycles
instead of three and a half. A run of 16-bit PRBs goes at one per six cycles, as
fast as the parser takes their six entries.
