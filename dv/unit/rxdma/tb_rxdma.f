rtl/tba_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_grid_pkg.sv
rtl/tba_rxdma_pkg.sv
rtl/tba_ram_2p.sv
rtl/tba_rxpack_fifo.sv
rtl/tba_rxpack_comp.sv
rtl/tba_rxpack.sv
rtl/tba_rxdma_ring.sv
rtl/tba_rxdma_in.sv
rtl/tba_rxdma_axi.sv
rtl/tba_rxdma.sv
dv/unit/rxdma/tba_rxdma_order_model.sv
dv/unit/rxdma/tba_rxdma_order_sva.sv
dv/unit/rxdma/tba_rxdma_binds.sv
dv/unit/rxdma/tb_rxdma.sv
