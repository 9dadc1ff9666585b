Implementation
--------------

We synthesize the whole design at the slow corner to count its cells,
estimate its timing and measure its storage, and we prove that netlist
equal to the RTL. Layout, sign-off timing and the equivalence of routed
netlists run unit by unit, because each block is more than 280,000 cells
and a single layout is limited to 40,000. Every unit is laid out whole, at full
size, from one set of flow settings (``syn/config.mk``) and one constraint
file (``syn/tba.sdc``). The tools behind each target are listed in
``tools/README.rst``.

Constraints
~~~~~~~~~~~

=====================  ===========================================================
Item                   Value
=====================  ===========================================================
Clock ``i_clk``        2,034 ps (491.52 MHz)
Clock uncertainty      50 ps for setup, 50 ps for hold
Input delay            600 ps maximum, 50 ps minimum, on every input, reset included
Output delay           600 ps maximum, 50 ps minimum, on every output
Corners                WC (RVT, SS, 0.63 V, 100 C) and BC (RVT, FF, 0.77 V, 25 C)
Macros                 fakeram7_256x32, fakeram7_64x256 and fakeram7_128x64,
                       with one timing view used at both corners
=====================  ===========================================================

Port delays are given against ``i_clk`` itself, so an input's hold check
does not get the latency of the unit's own clock tree. We keep that pessimism
on purpose. The only timing exceptions are on the crossing of the fronthaul
stream clock ``i_fh_clk``. Its paths are bounded to one core period
(2,034 ps) in both directions instead of being cut, because a FIFO entry is
read two ``i_clk`` edges after its pointer moves, and hold between the two
unrelated clocks is not checked.

Whole design (``make synth``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole-design figures below were measured on the release 1.1 RTL
(commit 607d666) with ``make synth NPROC=2``. Later commits change the
testbench, the proofs and documents only.

=====================================  ==================  ==================
Figure                                 ``tba_top``         ``tba_rx_top``
=====================================  ==================  ==================
Cells                                  286,246             324,271
Flip-flops                             71,102              102,926
Area (cells and macros)                97,162 um2          94,258 um2
Setup slack, synthesis estimate, WC    +10 ps              +5 ps
Clock relaxed by synthesis             no                  no
Storage                                1,071,742 bits      1,097,166 bits
=====================================  ==================  ==================

Both estimates meet the 2,034 ps clock at 491.52 MHz. The downlink's latest
path runs from ``i_rst_n`` to ``o_axi_rready`` through the reset gating of
the read ready, and the receive block's inside the FFT's input rotator, from
``u_fft.u_rot.u_mul_qc.prod_r`` to ``u_fft.u_rot.sum_q_r``. The figures move
by a few hundred cells and some tens of ps between runs with other thread
counts: with 8 threads the two blocks gave 287,206 cells (+45 ps) and
324,761 cells (+6 ps) on commit 928d228. On the release 1.0 RTL the
downlink block was 278,515 cells with +4 ps, and before that release's RTL
changes 282,010 cells with +8 ps. The receive block's storage is split by
unit in the pool notes.

Storage is the designed bits of every memory array plus every flip-flop.
The downlink block's limit is 1.1 Mbit, and its stores are these.

================================  =========  ==========
Store                             Instances  Bits
================================  =========  ==========
RAM 256 x 32 (page pool)          88         720,896
RAM 800 x 220 (grid store)        1          176,000
RAM 510 x 72                      1          36,720
RAM 254 x 72                      1          18,288
RAM 512 x 32                      1          16,384
RAM 83 x 64                       2          10,624
RAM 126 x 72                      1          9,072
RAM 128 x 64                      1          8,192
RAM 62 x 72                       1          4,464
Flip-flops                                   71,102
Total                                        1,071,742
================================  =========  ==========

The total is within the limit by 28,258 bits. The relock drain and the
window rule of this release added 4 flip-flops to the 1,071,738 bits
measured before them. Moving the window and pulse
tables out of the frame bank left the count almost level, 18 bits above the
1,071,720 before the change: the register file lost its committed copy of
both tables (4,045 flip-flops fewer), while the CP unit gained a second
window bank per carrier (2,104) and the CFR a second pulse bank with
per-stage, per-antenna settings (1,896). The 118 macros (99
fakeram7_256x32, 14 fakeram7_64x256 and 5 fakeram7_128x64) hold 1,081,344
bits. Flip-flops are about 31,000 over the 40,000 of the architecture's
budget, and the margin left is small.

Units (``make synth-UNIT``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit synthesized alone at WC, on the RTL of commit 928d228 ("Flow
rules: the receive block's units and top, each synthesized from the receive
file list"), and ``tba_regs`` again on the release RTL (commit 607d666),
whose only difference for the downlink units is the VERSION constant that
``tba_regs`` reads. The slack is the synthesis estimate of the latest path,
which layout then repairs.

=========  ======  ==========  ===========  ==========  ===========================================================
Unit       Cells   Flip-flops  Area (um2)   Slack (ps)  Latest path
=========  ======  ==========  ===========  ==========  ===========================================================
tba_fft    38,200  9,978       10,848       +12         ``g_stage[1].g_twiddle.u_twiddle.tw_re_r`` to ``part_ii_r``
tba_grid   9,025   2,368       20,975       +15         ``u_comp.lane_busy_r`` to ``u_rd.lower_r``
tba_cfr    89,964  18,927      12,938       -19         ``g_stage[1].u_stage.p_ii4_r`` to ``term_i5_r``
tba_cpw    32,372  9,365       5,394        +3          ``suffix_r`` to ``u_window.u_sfx_q.lo_r``
tba_mix    22,871  4,436       3,394        +11         ``i_cfg`` to ``gprod_q_r``
tba_pool   6,556   462         30,835       +772        ``wr_page_r`` to the macros' ``wd_in``
tba_sched  17,195  4,808       2,414        +15         ``i_page_free`` to ``u_pages.list_cnt_r``
tba_dma    12,870  3,566       1,803        0           ``i_ring_cfg`` to ``g_ring[0].u_ring.e_daddr_r``
tba_regs   22,337  5,776       3,039        +6          ``u_axil.rd_addr_r`` to ``u_axil.grp_data_r``
tba_timer  2,892   805         403          +11         ``a_r[127]`` to ``b_r[149]``
tba_duc    22,560  9,098       3,897        +4          ``u_hb2.g_pair[0].u_mul_i.lo_r`` to ``prod_r``
tba_dac    5,144   1,389       695          +2          ``u_meter.tag4_r`` to ``u_meter.acc_r``
=========  ======  ==========  ===========  ==========  ===========================================================

Layout (``make pnr-UNIT``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit was laid out again on the RTL of commit 928d228, after
``tba_fft``, ``tba_grid``, ``tba_pool``, ``tba_regs`` and ``tba_dac`` had
changed since release 1.0. Each ran as
``make pnr-UNIT equiv-UNIT FLOW_CORES=2 NPROC=2`` (``FLOW_CORES=3`` for
``tba_cfr``), one unit at a time, with the settings and constraints of the
release unchanged. ``tba_regs`` was laid out once more on the release RTL
(commit 607d666) after the VERSION register moved to 1.1, and its row is
that run. The other units' RTL is the same on both commits. The figures come
from ``tools/flow_summary.py`` on the
results. Slack is the worst in ps on the extracted parasitics of the routed
unit, and cells are those of the unit's synthesis. The time covers the
unit's synthesis, layout and corner report.

=========  ======  ======  ==========  ========  =======  ========  =======  ===========  ========
Unit       Cells   Macros  Core (um2)  WC setup  WC hold  BC setup  BC hold  Equivalence  Time (s)
=========  ======  ======  ==========  ========  =======  ========  =======  ===========  ========
tba_fft    38,200  12      27,420      +171.07   +40.51   +972.05   +13.46   equal        111
tba_cfr    89,964  2       34,537      +178.07   +41.42   +853.88   +12.47   equal        185
tba_cpw    32,372  2       24,287      +199.45   +45.05   +509.26   +12.10   equal        140
tba_regs   22,337  0       24,287      +403.41   +59.51   +595.99   +21.54   equal        185
tba_duc    22,560  0       9,723       +122.65   +40.44   +794.89   +10.24   equal        63
tba_grid   9,025   13      53,604      +488.46   +36.96   +636.95   +17.78   equal        169
tba_mix    22,871  1       24,287      +127.45   +42.23   +799.08   +13.60   equal        96
tba_pool   6,556   88      78,591      +948.20   +62.15   +1162.75  +16.65   equal        158
tba_sched  17,195  0       6,017       +692.98   +49.31   +1095.85  +15.65   equal        74
tba_dma    12,870  0       4,491       +118.04   +47.37   +587.72   +20.65   equal        68
tba_timer  2,892   0       24,287      +456.75   +23.81   +639.14   +14.54   equal        39
tba_dac    5,144   0       24,287      +227.82   +47.53   +959.24   +14.22   equal        112
=========  ======  ======  ==========  ========  =======  ========  =======  ===========  ========

All twelve pass. Every unit finished with no router violation and with wires
on every signal net, and no slack is negative at either corner. The seven
units whose RTL did not change gave the same figures as in release 1.0. Of
the changed ones, ``tba_pool`` grew from 3,673 to 6,556 cells and
``tba_dac`` lost about 200 ps of WC setup margin (+431.52 ps before), its
latest path now running inside ``u_meter`` from ``square_q3_r`` to
``mag4_r``. The five changed units were laid out while two long simulations
shared the machine, which can lengthen their times.

Units with several thousand port bits (``tba_timer``, ``tba_dac``,
``tba_cpw``, ``tba_mix``, ``tba_regs`` and ``tba_cfr``) get a fixed square die
of 160 um (190 um for ``tba_cfr``) so that every pin has a track on the edge.
The others are sized at 40% utilization.

``tba_cpw`` used to miss hold on its configuration inputs (-169.31 ps at WC
and -86.45 ps at BC). The 2,048-bit window table was loaded straight from
the ``i_cfg`` port, so about 4,700 input bits each needed some 200 ps of
delay against a 240 ps clock tree, and hold repair stopped at its buffer
limit. The tables now arrive over the one-tap-per-cycle load record, which
is registered on entry, and only 26 flip-flops see the short paths from that
port.

Earlier runs used a hold uncertainty of 50 ps. Hold repair then ran out of
buffers on ``tba_grid`` (BC hold -3.42 ps, and -17.69 ps with a 20 ps repair
margin), ``tba_cfr`` (WC hold -285.70 ps) and ``tba_cpw`` (WC hold -207.69 ps),
while ``tba_fft`` passed (BC hold +1.47 ps). The margin was then lowered to
10 ps, and the unit figures in the table above were measured at 10 ps.

Hold at 50 ps
~~~~~~~~~~~~~

The hold uncertainty is back at 50 ps on both clocks, because no derate
covers variation of the clock tree at the fast corner. Before repair, a
unit's hold misses come from three kinds of path. The counts below are
endpoints with negative hold slack on the placed unit with its clock tree,
before any repair, by the start and end of their worst path.

=========  ======  ========  ========  ========  ========  ========  ==========
Unit       Corner  Input to  Input to  Register  Register  RAM to    Worst (ps)
                   register  RAM       to        to RAM    register
                                       register
=========  ======  ========  ========  ========  ========  ========  ==========
tba_grid   WC      368       0         0         0         0         -205.22
tba_grid   BC      373       0         1,785     51        0         -130.89
tba_cpw    WC      3,408     64        0         0         16        -266.43
tba_cpw    BC      3,412     64        4,887     0         0         -159.70
tba_fft    WC      380       0         20        0         0         -201.61
tba_fft    BC      388       0         6,618     202       0         -113.67
=========  ======  ========  ========  ========  ========  ========  ==========

- Inputs. The 50 ps minimum input delay counts from the clock at the port,
  while the registers behind an input are clocked through the tree, up to
  160 ps later at BC and 270 ps at WC. An input that reaches a register
  without logic between them needs up to 270 ps of added delay, most of it
  at WC. In ``tba_cpw`` the symbol queue writes each hand-over record from
  ``i_play`` straight into every entry, so 2,760 entry bits hang on that
  one port.
- Register to register. At BC the clock-to-output delay of a register and
  one gate come to less than the 50 ps uncertainty. Every register that
  follows another with little or no logic between them (the FFT's delay
  lines, pipeline copies of a word) misses by up to 32 ps.
- RAM pins. The RAM models have a hold time of 50 ps on their inputs at both
  corners.

Hold repair adds delay cells on these paths, and by default it stops once
it has added as many as 20 % of the unit's cells. With the earlier
settings, ``tba_cpw`` reached that limit after clock-tree synthesis
(7,604 buffers) and again after global routing (9,128) and ended with
-17.15 ps of BC hold. ``tba_fft`` reached it after clock-tree synthesis, and
the repair after global routing then met the hold margin only by spending
setup slack down to +0.78 ps, so the routed unit missed WC setup by
-95.08 ps. ``tba_grid`` passed with +3.10 ps of BC hold.

We now let hold repair add as many delay cells as the unit has cells
(``TBA_HOLD_BUFFER_PERCENT = 100`` in ``syn/config.mk``). The flow scripts
take no setting for this limit, so ``syn/hold_buffers.tcl`` runs before
clock-tree synthesis and before global routing and adds it to each of the
flow's repair calls. The constraints and the hold margin of 10 ps are
unchanged. A repair that reaches the limit warns and goes on (the router's
option for this is set in ``tools/flow.mk``), so that the unit is still
routed and its hold is judged by the sign-off check.

The units below were laid out on commit 5bab6d2 with ``make pnr-UNIT
NPROC=2 FLOW_CORES=2`` and checked with ``make equiv-UNIT NPROC=2``, two
jobs at a time on a shared machine. Cells are those of the unit's
synthesis, and hold cells are the repair's delay cells left in the routed
netlist. The time covers synthesis, layout and the corner report. Every unit
finished with no router violation and with wires on every signal net, and
every routed netlist was proved equal to its RTL (exit 0). These ten runs
came before the warning option was set, and none of their repairs reached
the limit.

=========  ======  ==========  ========  =======  ========  =======  ========
Unit       Cells   Hold cells  WC setup  WC hold  BC setup  BC hold  Time (s)
=========  ======  ==========  ========  =======  ========  =======  ========
tba_fft    38,200  17,850      +111.65   +66.20   +913.51   +4.07    215
tba_grid   9,913   8,339       +323.56   +75.72   +573.98   +7.07    364
tba_cpw    32,372  22,525      +134.32   +70.71   +466.92   +9.65    367
tba_regs   21,804  12,930      +115.53   +75.65   +466.73   +9.91    84
tba_duc    22,560  17,708      +104.35   +72.20   +789.93   +8.59    178
tba_mix    22,871  9,587       +99.79    +50.10   +777.49   +9.14    118
tba_pool   6,556   1,420       +826.34   +59.44   +1129.13  +12.02   67
tba_dma    12,891  10,340      +87.69    +71.84   +505.11   +8.07    142
tba_timer  2,892   2,211       +335.79   +74.42   +583.42   +8.20    107
tba_dac    5,150   3,779       +126.57   +66.24   +676.94   +5.05    73
=========  ======  ==========  ========  =======  ========  =======  ========

The receive block's units and two of the fronthaul build's were laid out
the same way, with the warning option set, and all of them pass as well.
In ``tba_rxsched`` and ``tba_rxdma`` the repair after clock-tree synthesis
reached even the new limit, and the repair after global routing closed
hold. Without the warning option, ``tba_rxsched`` stopped there with an
error.

=============  =======  ==========  ========  =======  ========  =======  ========
Unit           Cells    Hold cells  WC setup  WC hold  BC setup  BC hold  Time (s)
=============  =======  ==========  ========  =======  ========  =======  ========
tba_rx_regs    7,841    4,009       +383.77   +74.65   +587.27   +9.52    60
tba_rx_timer   2,014    1,156       +562.62   +56.15   +677.47   +10.40   47
tba_adc        8,365    3,992       +121.68   +72.27   +936.28   +8.55    72
tba_ddc        46,261   31,605      +122.11   +72.57   +803.41   +8.45    126
tba_rxwin      5,764    3,272       +448.49   +77.71   +629.13   +10.01   52
tba_prach_occ  806      531         +709.28   +40.02   +748.21   +10.34   36
tba_prach      130,850  101,821     +91.43    +67.84   +464.43   +8.13    312
tba_rxsched    13,327   17,855      +467.86   +73.83   +689.26   +7.58    70
tba_rxfft      46,156   20,185      +108.36   +62.77   +513.07   +1.79    133
tba_rxpack     20,547   14,630      +393.37   +74.93   +601.51   +7.41    74
tba_rxdma      31,300   40,897      +138.74   +74.86   +549.92   +8.98    94
tba_rx_pool    13,184   3,086       +854.29   +84.73   +1100.47  +11.90   101
tba_fh_cdc     7,408    5,666       +696.76   +72.19   +743.75   +6.12    44
tba_fh_regs    3,324    1,355       +244.68   +44.23   +554.12   +9.83    35
=============  =======  ==========  ========  =======  ========  =======  ========

The other downlink units of the first table were also laid out again from
the same placement with the old limit of 20 %. ``tba_duc`` (BC hold
-19.13 ps), ``tba_dma`` (-16.74 ps) and ``tba_regs`` (-12.36 ps) then failed
as well. ``tba_timer``, ``tba_mix`` and ``tba_dac`` passed with WC setup and
both hold slacks within 7 ps of those in the table, and ``tba_pool``, whose
repair stays under the old limit, gave the same figures.

The price is area. The delay cells come to between a fifth of the unit's own
cells (``tba_pool``) and more than the unit's own cells (``tba_rxsched`` and
``tba_rxdma``). Where they sit in the three units of the first table,
traced from the routed netlists, follows the paths above.

=========  ==========  =======================================================
Unit       Hold cells  Largest groups, by the register they lead to
=========  ==========  =======================================================
tba_fft    17,850      8,051 the flip-flop delay lines (``shift_r``), the rest
                       the butterflies' pipeline registers and the inputs
tba_grid   8,339       3,404 the registers behind ``i_wbeat``,
                       ``i_rb_written`` and ``i_job_start``, 2,188 the
                       compressor's ``fifo_word_r``, ``rb_data_r`` and
                       ``hold_r``
tba_cpw    22,525      8,186 the window bank (``u_bank.bank_r``) behind the
                       registered load record, 3,846 the queue entries and
                       their page masks behind ``i_play``
=========  ==========  =======================================================

Each input bit of ``tba_grid`` meets a single register, and the inputs of
``tba_fft`` meet its sample register and a job table of a few entries (288
endpoints), so registering them would gain little. In ``tba_cpw``,
registering the hand-over record on entry, as was done for the table load,
would leave only the record's own bits at the port and could save most of
the 3,846 cells. It moves the queue's hand-over and lateness test by a
cycle, though, and has not been done.

Units changed after commit 5bab6d2 (``tba_sched``, ``tba_cfr``,
``tba_fh_parse``, ``tba_fh_prb`` and ``tba_fh_sym``) and ``tba_dma_regs``,
which the runs above left out, were laid out on the RTL of commit b29adb3,
the RTL of this landing, with the same settings and the warning option.
Every one passes with no router violation, wires on every signal net and
its routed netlist proved equal to its RTL. With the two tables above this
covers all 30 units of ``make pnr`` at the present constraints.

============  =======  ==========  ========  =======  ========  =======  ========
Unit          Cells    Hold cells  WC setup  WC hold  BC setup  BC hold  Time (s)
============  =======  ==========  ========  =======  ========  =======  ========
tba_cfr       101,556  33,440      +269.12   +57.65   +884.16   +7.29    --
tba_sched     17,040   10,404      +444.11   +73.71   +621.83   +8.16    57
tba_dma_regs  590      284         +370.19   +48.69   +585.40   +12.62   32
tba_fh_parse  7,109    3,233       +444.45   +60.05   +657.54   +6.80    37
tba_fh_prb    3,085    2,187       +650.42   +61.50   +722.22   +10.51   34
tba_fh_sym    8,017    4,507       +189.18   +75.58   +498.44   +8.52    46
============  =======  ==========  ========  =======  ========  =======  ========

``tba_cfr`` ran with three cores (``FLOW_CORES=3``) while other jobs shared
the machine, and its time was not recorded. Its unit synthesis now meets the
clock by 4 ps (it missed by 19 ps before its sums were split), and
``tba_sched`` by 4 ps, ``tba_fh_parse`` by 2 ps and ``tba_fh_sym`` by 14 ps.
The new CFR needs about 40 % fewer delay cells than the old RTL laid out
with the same settings (33,440 against 54,922), because its reset, lock and
table record are registered on entry.

The whole blocks, synthesized with ``make synth`` on the same RTL, meet the
estimate: ``tba_top`` 293,716 cells, 74,471 flip-flops, +27 ps and
1,075,111 bits of storage; ``tba_fh_top`` 306,524 cells, 78,052 flip-flops,
+8 ps and 1,078,692 bits; ``tba_rx_top`` (RTL unchanged) 324,271 cells,
102,926 flip-flops, +5 ps and 1,097,166 bits. The synthesized netlists
of both downlink builds were proved equal to their RTL
(``make equiv-synth-tba_top``, ``make equiv-synth-tba_fh_top``), and both
pass their gate-level runs (``make gatesim``, ``gatesim-top``,
``gatesim-fh``, ``gatesim-fh-top``): 13 and 7 control outputs known from
an unknown state through reset, ``tb_top:smoke`` over 600,656 cycles at
70.20 to 70.22 dB and ``tb_fh_top:smoke`` with 87 frames at 69.96 to
70.00 dB.

Equivalence (``make equiv-UNIT``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The routed netlists of all twelve units, laid out on commit 928d228 as
above, were proved equal to the RTL of their unit with ``make equiv-UNIT
NPROC=2``, with the macros compared at their pins. Every check ended with
exit 0 and a checked certificate. Where the RTL has reads that can pass the
end of an array, constants with unknown bits or outputs left unknown, the
check lets such an x take any value in the netlist.

=========  ===========  ===============  ==========================================  ========
Unit       Verdict      Macros compared  x of the RTL                                Time (s)
=========  ===========  ===============  ==========================================  ========
tba_fft    equal        12               none                                        32
tba_cfr    equal        2                constants with unknown bits                 108
tba_cpw    equal        2                an index, ``u_queue.o_head_sym`` and        26
                                         ``u_queue.o_head_playable``
tba_regs   equal        0                none                                        23
tba_duc    equal        0                none                                        19
tba_grid   equal        13               constants with unknown bits                 10
tba_mix    equal        1                none                                        35
tba_pool   equal        88               none                                        5
tba_sched  equal        0                constants and an index                      10
tba_dma    equal        0                constants with unknown bits                 12
tba_timer  equal        0                none                                        3
tba_dac    equal        0                constants with unknown bits                 14
=========  ===========  ===============  ==========================================  ========

The notes of release 1.0 named the x rule for ``tba_grid``, ``tba_sched``,
``tba_dma`` and ``tba_dac`` only. On this RTL the synthesis references of
``tba_cfr`` and ``tba_cpw`` name x as well, so the rule applies to six units.

The synthesized netlists of both blocks were proved equal to the release RTL
(commit 607d666) with ``make equiv-synth-tba_top NPROC=2`` and then
``make equiv-synth-tba_rx_top NPROC=2``, one after the other.

===================================  ===========================  ===========================
Item                                 ``tba_top``                  ``tba_rx_top``
===================================  ===========================  ===========================
Verdict                              equal (exit 0, certificate   equal (exit 0, certificate
                                     checked)                     checked)
Netlist                              286,246 cells, 118 macros    324,271 cells, 125 macros
Registers                            matched freely, 71,102 in    matched freely, 102,926 in
                                     the netlist                  the netlist
x of the RTL                         may take any value           may take any value
===================================  ===========================  ===========================

Both checks ran on 2 threads while other jobs shared the machine. On commit
928d228, before the receive write master's two fixes and the PRACH capture
change, the same targets passed on 287,206 and 324,761 cells, comparing 445
and 252 output ports and 8,337 and 5,659 macro pins, in 4.4 and 9.0 minutes
with a peak of 9.9 and 11.7 GB. The x of the downlink RTL come from
constants with unknown bits, indices that can pass the end of an array and
the two head outputs of the CP unit's symbol queue (``o_head_sym`` and
``o_head_playable``). Those of the receive RTL come from constants, indices
and a memory read that can pass the end of its array, which is the PRACH
decimator's history of 35 words. The check takes as many threads as
``NPROC``. All run times in these notes were taken on a shared machine under
load.

The shared half-band kernel of ``tba_duc`` replaced two copies of the same
structure. The synthesized netlists of the old and the new ``tba_duc`` are the
same cells, pins and ports, 22,560 cells and 9,098 flip-flops each, with a
one-to-one renaming of internal names. A direct check of the old netlist
against the new RTL gave no verdict, because no register kept its name. A probe that swapped one AND gate for an OR in the routed
``tba_timer`` was found not equal.

Gate level (``make gatesim*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every gate-level target runs the synthesized netlist of its block on the
release RTL (commit 607d666) with the ASAP7 cell models (zero delay) and our macro models,
starting from unknown values. The downlink targets use the netlist of
``synth-tba_top`` and the receive targets that of ``synth-tba_rx_top``, which
the equivalence runs above proved.

The reset tests (``dv/gate/tb_gate_reset.sv`` and
``dv/gate/tb_gate_rx_reset.sv``) hold the inputs idle and reset low for 32
cycles. From the eighth cycle of reset and over the 2,000 cycles after it,
every control output below must be known, and the AXI4 valids must be low in
reset. The data outputs are only reported, because no frame pulse, sample or
read arrives.

==============  ================================================================
Block           Control outputs checked
==============  ================================================================
``tba_top``     ``o_axil_awready``, ``o_axil_wready``, ``o_axil_bvalid``,
                ``o_axil_arready``, ``o_axil_rvalid``, ``o_axi_arvalid``,
                ``o_axi_rready``, ``o_axi_awvalid``, ``o_axi_wvalid``,
                ``o_axi_wlast``, ``o_axi_bready``, ``o_dac_valid``, ``o_irq``
``tba_rx_top``  ``o_axil_awready``, ``o_axil_wready``, ``o_axil_bvalid``,
                ``o_axil_arready``, ``o_axil_rvalid``, ``o_axi_awvalid``,
                ``o_axi_wvalid``, ``o_axi_wlast``, ``o_axi_bready``, ``o_irq``
==============  ================================================================

The top-level targets hand one line of the run list to the test runner, with
the gate-level file list in place of the testbench's own. ``tb_top:smoke``
runs with its post-run accuracy check, and ``tb_rx_top:smoke`` with its
pre-run stimulus step and its post-run model check. The receive list leaves
out the page census, the pool watch and the write master's order checker,
which are bound to inner signals that the netlist does not keep. The AXI
port rules stay in.

=======================  ======  ============================================
Target                   Result  Figures
=======================  ======  ============================================
``make gatesim``         pass    13 control outputs known over 2,024 cycles,
                                 160 data bits unknown at the end
``make gatesim-top``     pass    600,656 cycles, scoreboard and counters met,
                                 0 sample errors, SNR 70.20 to 70.22 dB on
                                 the three antennas with signal
``make gatesim-rx``      pass    10 control outputs known over 2,024 cycles,
                                 205 data bits unknown at the end
``make gatesim-rx-top``  pass    122,321 cycles, 4 slots and 16 antenna
                                 blocks met the model, SNR 68.88 to 73.03 dB,
                                 largest bin error 0.52 of its bound
=======================  ======  ============================================

Each target synthesizes its block first (about 1 to 2 minutes). The
simulations took 7 to 13 s for the reset tests, and 38 s and about 3 minutes
for the receive and downlink smoke runs, on a loaded machine. An earlier run
of ``make gatesim-top`` on the release 1.0 RTL took 36 min, and we have not
found why it took so much longer.

On commit 928d228 ``make gatesim-rx`` failed. ``o_axi_wlast`` came straight
from ``w_last_r`` in ``tba_rxdma_axi``, a data register with no reset that
was loaded only with a W beat, so it stayed unknown until the first write.
The register is now reset, as the other AXI controls are, and the test
passes. The unknown data bits at the end are ``o_axil_rdata`` (32),
``o_axil_rresp`` (1 of 2), ``o_axi_awaddr`` (36 of 40), ``o_axi_awlen`` (8)
and ``o_axi_wdata`` (128), with every valid low.

As a probe, one inverter was put in front of bit 23 of the FFT rotator's Q
sum (``u_fft.u_rot.sum_q_r``) in a copy of the receive netlist. The smoke
run then still printed its pass line, and its post-run model check failed on
all 16 antenna blocks of both carriers, with the SNR at 23.7 to 27.9 dB.

Receive block layout (``make pnr-rx``, ``make equiv-rx``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive block ``tba_rx_top`` is laid out unit by unit in the same way as
the downlink block, from the same flow settings and the same constraints:
the clock, uncertainties and port delays of the table above, the same
utilization rule and no exceptions. Synthesis of each unit reads the receive
file list.

The block splits into its eleven unit instances and the page pool. The pool
is built through ``tba_rx_pool``, a wrapper that fixes ``tba_pool`` at the
receive block's 113 pages and two ports, so the pool is synthesized and laid
out at the size ``tba_rx_top`` instantiates. Only the top level's own glue
is left outside every unit: the OR of the busy flags and the multiplexer
that shares the pool's window write port between the window unit and the
PRACH capture.

Every unit was laid out on the current RTL with
``make pnr-UNIT equiv-UNIT NPROC=2 FLOW_CORES=2``, at most two units at a
time. The figures come from ``tools/flow_summary.py``, with slack in ps on
the extracted parasitics of the routed unit and cells from the unit's
synthesis.

=============  =======  ======  ==========  ========  =======  ========  =======  ===========
Unit           Cells    Macros  Core (um2)  WC setup  WC hold  BC setup  BC hold  Equivalence
=============  =======  ======  ==========  ========  =======  ========  =======  ===========
tba_prach      130,850  0       53,217      +160.20   +33.32   +511.81   +12.89   equal
tba_ddc        46,261   0       18,628      +90.41    +43.39   +780.12   +11.62   equal
tba_rxfft      46,156   12      29,963      +116.12   +43.61   +486.34   +10.17   equal
tba_rxdma      31,300   0       12,201      +200.85   +48.66   +568.85   +14.66   equal
tba_rxpack     20,547   0       8,098       +514.82   +49.44   +648.95   +13.56   equal
tba_rxsched    13,327   0       5,139       +546.71   +43.45   +690.20   +16.83   equal
tba_rx_pool    13,184   113     102,558     +893.62   +56.66   +1112.68  +12.82   equal
tba_adc        8,365    0       2,718       +208.17   +46.19   +952.97   +13.33   equal
tba_rx_regs    7,841    0       2,452       +620.09   +25.77   +700.99   +18.97   equal
tba_rxwin      5,764    0       1,944       +572.58   +42.55   +680.84   +17.21   equal
tba_rx_timer   2,014    0       675         +578.35   +23.82   +683.77   +19.40   equal
tba_prach_occ  806      0       241         +686.90   +21.76   +737.81   +20.00   equal
=============  =======  ======  ==========  ========  =======  ========  =======  ===========

All twelve pass. Every unit finished with no router violation and with wires
on every signal net, and no slack is negative at either corner. The units
hold 326,415 cells and 125 macros in 237,834 um2 of core.

``tba_rxdma`` and ``tba_rx_regs`` were laid out again on the release RTL
(commit 607d666), after the write master's WLAST register gained its reset
and its ring's size check its signed compare, and after the VERSION register
moved to 1.1. Their rows are those runs. The other receive units' RTL is the
same on the release commit.

``tba_prach`` was laid out again after its capture took the decimator and
format 4 outputs without a register between and gained a pass around its
empty write queue. Synthesis counts 568 more cells than before, its estimate
leaves 17 ps at WC on the mixer's product (a path the change did not touch),
and the routed unit is the row above.

The corner report now also counts the data ports that lack a minimum or a
maximum delay in the constraints of the final timing, and the layout check
fails a unit that has one. Every port of the twelve units has both.

No receive unit needed the fixed die. ``tba_rx_regs`` (1,786 ports) and
``tba_adc`` (1,198 ports) are the widest, and their pins found tracks on the
edge of a core sized at 40% utilization. No unit needed an RTL change for
timing either. The synthesis estimate of ``tba_rxfft`` missed the clock by
15 ps on the twiddle product of the last FFT stage, and timing repair in
layout closed that path, leaving +116.12 ps at WC.

The routed netlists of all twelve units were proved equal to their RTL, each
with exit 0, and with the macros compared at their pins (12 in
``tba_rxfft``, 113 in ``tba_rx_pool``). For ``tba_prach``, ``tba_rxsched``,
``tba_rxdma`` and ``tba_rxwin`` the reference names an x, and the check lets
it take any value in the netlist. A probe that swapped one NAND2 cell for a
NOR2 in the routed ``tba_prach_occ`` was found not equal.

The wrapper passed the Verilator, slang and design lint of ``tba_rx_top``,
and the ``tb_rx_top`` runs ``smoke``, ``prach0`` and ``pool_high`` passed in
both simulators on it.

Wall times, on a shared and loaded machine with two threads per job:

=============  ===============  =================
Unit           Layout (s)       Equivalence (s)
=============  ===============  =================
tba_prach      236              108
tba_ddc        123              105
tba_rxfft      133              72
tba_rxdma      127              29
tba_rxpack     119              19
tba_rxsched    87               16
tba_rx_pool    216              10
tba_adc        101              6
tba_rx_regs    35               6
tba_rxwin      78               6
tba_rx_timer   59               3
tba_prach_occ  44               3
=============  ===============  =================

The layout times include the unit's synthesis.

Five units have paths from an input port straight to an output port:
``tba_rx_timer`` from ``i_relock`` to ``o_locked``, ``tba_rxsched`` from
``i_free_valid`` to ``o_win_ret_ready``, and ``tba_rx_regs``, ``tba_rxwin``
and ``tba_prach_occ`` from ``i_rst_n``. Each is timed against both port
delays in its own unit and meets WC with at least 572 ps to spare. A path
that runs through two units of ``tba_rx_top`` is not timed as a whole,
because the block is never laid out at once.

Not run
~~~~~~~

- A layout of the whole design at once. Units only, as above.
- A layout of ``tba_rx_top`` at once, and timing of its glue between units.
- The gate-level tests on routed netlists, and any top-level run beyond
  ``smoke`` on the synthesized netlists.
- A DRC or LVS of the GDS beyond the router's own checks.
