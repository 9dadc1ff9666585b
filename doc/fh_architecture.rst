Touba-LPHY fronthaul build architecture
========================================

The fronthaul build ``tba_fh_top`` is the downlink block with a split 7.1
ingress in place of the DMA. Every unit from the register file to the DAC
ports sits in one core module, ``tba_dl_core``, which both builds
instantiate, so the two builds share their wiring as well as their units.
``tba_top`` is ``tba_dma``, its ring registers (``tba_dma_regs``) and the
core. ``tba_fh_top`` is the fronthaul ingress and the same core.

.. code-block:: text

     i_fh_clk domain           |  i_clk domain
     AXI4-Stream 64 bit ==> tba_fh_cdc ==> tba_fh_parse ==> tba_fh_prb ==> grid store write port
                               |                |  verdicts      |  claims
                               |           tba_fh_sym <==> scheduler, grid store (slot free, written masks)
     AXI4-Lite --> core register file --> page port --> tba_fh_regs (settings, counters)

Core interface
--------------

The core exposes to its ingress what ``tba_dma`` used inside ``tba_top``:
the scheduler's symbol requests, descriptor results, grid done and grid error,
job zero notices, the grid store's write port and slot frees, the output time,
the flush and the frame bank in force. Two things are new. The grid store
takes a written mask of 100 bits per stream, and its reader zeroes every RB
whose bit is clear. The DMA build ties the mask to ones. The register file
hands the words 0x100 to 0x17F to the ingress's own page unit through a page
port, and takes two interrupt set bits back. In the DMA build the page unit
is ``tba_dma_regs``, which holds the ring registers that used to sit in
``tba_regs``, with the same behaviour to the cycle. ``ID`` bits [7:0] come
from a parameter of the core.

Units
-----

==============  ==========================================================  ====================================
Unit            Function                                                    Storage
==============  ==========================================================  ====================================
tba_fh_cdc      asynchronous FIFO of stream beats, gray pointers through    32 x 76 bits in a two-clock flop
                the synchronizer wrapper, start-of-frame and cut marks,     array
                both resets joined
tba_fh_parse    header checks at one beat per cycle, byte realignment,      flops
                the outcome of every frame, whole aligned PRBs out
tba_fh_prb      PRB claims, BFP expansion to s2.13 or 16-bit pass,          flops
                three 128-bit grid beats per PRB
tba_fh_sym      open symbols per carrier, slot binding, verdicts, pending   8 x 100 written bits, 100 pending
                and written masks, completion, seal, grid done and error    bits
tba_fh_regs     fronthaul page settings, 14 saturating counters,            flops
                interrupt set bits
==============  ==========================================================  ====================================

.. include:: fh_arch/cdc.rst

.. include:: fh_arch/parse.rst

.. include:: fh_arch/prb.rst

.. include:: fh_arch/sym.rst

.. include:: fh_arch/regs.rst
