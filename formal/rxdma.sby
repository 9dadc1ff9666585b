[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 28

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS tba_pkg.sv tba_rx_pkg.sv tba_rxdma_pkg.sv tba_ram_2p.sv tba_rxpack_fifo.sv tba_rxdma_ring.sv tba_rxdma_in.sv tba_rxdma_axi.sv tba_rxdma.sv tba_rxdma_order_model.sv tba_rxdma_fv.sv --top tba_rxdma_fv --blackboxed-module tba_ram_2p
cutpoint -blackbox
cutpoint tba_rxdma_fv/u_dut.u_axi.w_data_r tba_rxdma_fv/u_dut.u_wbuf.out_r
prep -top tba_rxdma_fv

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
