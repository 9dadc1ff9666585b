Touba-LPHY architecture
=======================

The block turns frequency-domain OFDM symbols in DDR into four 122.88 Msps
antenna streams. Two LTE carriers share four antennas, which gives eight
carrier-antenna streams, and all eight pass through one 2048-point IFFT. One
clock of 491.52 MHz runs everything, so every sample strobe is a cycle count
and there is no clock crossing.

.. code-block:: text

   AXI4-Lite --> tba_regs ---- frame bank, commands, counters ---- tba_timer <-- i_frame_pulse
                    | page port, 0x100 to 0x17F                       | symbol records
              tba_dma_regs (ring registers)                           |
                |                                                     |
   AXI4 <==> tba_dma ==> tba_grid ==> tba_fft ==> page pool ==> tba_cpw --> tba_duc --> tba_mix --> tba_cfr --> tba_dac --> DAC ports
                ^           ^            ^           ^             ^
                +-----------+----------- tba_sched --+-------------+

   tba_top = tba_dma + tba_dma_regs + tba_dl_core (every other unit)

Unit interfaces
---------------

The shared units, from the register file to the DAC ports, sit in one core
module, ``tba_dl_core``, and their ports are fixed there. Every record, job
and beat type is in ``tba_pkg``. ``tba_top`` holds ``tba_dma``, its ring
registers in ``tba_dma_regs`` and the core. The fronthaul build puts a split
7.1 ingress around the same core, as described in "Touba-LPHY fronthaul build
architecture" (``doc/fh_architecture.rst``). The front end hands work along
as records and jobs with valid and ready. The back end from ``tba_cpw`` to
the DAC port runs at a fixed rate without flow control, and each unit there
has a fixed latency constant in the package.

=================  ====================  ==================================================
From               To                    What
=================  ====================  ==================================================
tba_regs           tba_cpw, tba_cfr      ``tbl_wr_t``, one table tap per cycle after every commit
tba_regs           tba_dma_regs          page port: writes and read address of 0x100 to 0x17F
tba_dma_regs       tba_regs              claim, read word and hit, two interrupt set bits
tba_dma_regs       tba_dma               ring settings, enable, abort and tail writes, head and
                                         state back
tba_timer          tba_sched             ``sym_rec_t`` per carrier and symbol, at record time T
tba_sched          tba_dma               ``dma_sym_t`` per transmitted symbol
tba_dma            tba_sched             ``desc_res_t``, grid done and grid error per job
tba_sched          tba_dma               ``job_zero_t`` when a job turns zero
tba_dma            tba_grid              ``grid_beat_t`` per 128-bit beat, back-pressure to RREADY
tba_sched          tba_grid              ``ifft_job_t`` to start an IFFT job
tba_grid           tba_fft               2048 bins per job, one per cycle, job fields with bin 0
tba_fft            page pool             one write per cycle in bit-reversed order
tba_fft            tba_sched             job done
tba_sched          tba_cpw               ``play_t`` per symbol, zero symbols included
tba_cpw            tba_sched             page free, one per cycle
tba_cpw            tba_duc               ``bb_beat_t``, stream s at output-time phase 2s of 16
tba_duc            tba_mix               ``duc_beat_t``, one antenna and both carriers per cycle
tba_mix            tba_cfr, tba_dac      ``ant_beat_t``, antennas in turn
=================  ====================  ==================================================

Memories
--------

Every RAM sits behind ``tba_ram_sp`` (one port) or ``tba_ram_2p`` (one write
and one read port, flops only). An array over 4,096 bits maps to the ASAP7
fakeram macros, and a smaller one stays in flops. ``tba_delay_line`` gives a
fixed delay on a one-port macro by storing sample pairs and alternating one
read and one write access. The page pool holds 88 pages of 256 x 32 bits, one
macro each, so an IFFT write and a CP read never meet in one macro.

.. include:: arch/regs.rst

.. include:: arch/timer.rst

.. include:: arch/dma.rst

.. include:: arch/grid.rst

.. include:: arch/sched.rst

.. include:: arch/fft.rst

.. include:: arch/cpw.rst

.. include:: arch/duc.rst

.. include:: arch/mix.rst

.. include:: arch/cfr.rst

.. include:: arch/dac.rst

.. include:: implementation.rst
