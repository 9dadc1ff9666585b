rtl/tba_pkg.sv
rtl/tba_dma_pkg.sv
rtl/tba_dma_symq.sv
rtl/tba_dma_ring.sv
rtl/tba_dma_grid.sv
rtl/tba_dma_wr.sv
rtl/tba_dma.sv
dv/unit/dma/tb_dma_axi.sv
dv/unit/dma/tb_dma.sv
