# Receive write master: a slot's header only after its data responses, PROD
# by one on a header OKAY in slot order, a header error stops its ring and
# publishes nothing, a flush drains within its budget, and the AXI write rules.
#
# The write master is full size. Symbol blocks have 1 or 2 RBs, PRACH blocks
# are lost, rings have two or three slots and fixed settings with room for the
# largest block after the last antenna's offset, and no data is kept. The
# packer and the slave are constrained as the checker tba_rxdma_order_sva
# asserts them in simulation.
#
# prove: induction (k = 1) with lemmas, for every property but the drain ones.
# bmc: p_drain and p_drain_bound to depth 24. Their induction needs a bound of
#   the owed work by the write buffer's level, which is not written.
# cover: a published slot, a header error stop and a flush drain.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 28

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS tba_pkg.sv tba_rx_pkg.sv tba_rxdma_pkg.sv tba_ram_2p.sv tba_rxpack_fifo.sv tba_rxdma_ring.sv tba_rxdma_in.sv tba_rxdma_axi.sv tba_rxdma.sv tba_rxdma_order_model.sv tba_rxdma_fv.sv --top tba_rxdma_fv --blackboxed-module tba_ram_2p
cutpoint -blackbox
cutpoint tba_rxdma_fv/u_dut.u_axi.w_data_r tba_rxdma_fv/u_dut.u_wbuf.out_r
prep -top tba_rxdma_fv
prove: chformal -remove tba_rxdma_fv/p_drain tba_rxdma_fv/p_drain_bound
bmc: chformal -assert -remove tba_rxdma_fv/* tba_rxdma_fv/p_drain tba_rxdma_fv/p_drain_bound %u %d
cover: chformal -remove tba_rxdma_fv/h_* tba_rxdma_fv/g_lem_*

[files]
../rtl/tba_pkg.sv
../rtl/tba_rx_pkg.sv
../rtl/tba_rxdma_pkg.sv
../rtl/tba_ram_2p.sv
../rtl/tba_rxpack_fifo.sv
../rtl/tba_rxdma_ring.sv
../rtl/tba_rxdma_in.sv
../rtl/tba_rxdma_axi.sv
../rtl/tba_rxdma.sv
../dv/unit/rxdma/tba_rxdma_order_model.sv
tba_rxdma_fv.sv
