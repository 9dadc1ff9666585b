rtl/tba_pkg.sv
rtl/tba_fft_pkg.sv
rtl/tba_grid_pkg.sv
rtl/tba_regs_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_rxdma_pkg.sv
-v $TBA_CELL_VERILOG/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_INVBUF_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_AO_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_OA_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_SEQ_RVT_TT_220101.v
-v $TBA_CELL_VERILOG/empty.v
-f rtl/tba_models.f
$TBA_GATE_NETLIST
+incdir+dv/top
+incdir+dv/rxtop
dv/top/tba_tb_if.sv
dv/rxtop/tba_rx_tb_if.sv
dv/rxtop/tba_rx_axi_sva.sv
dv/rxtop/tba_rx_watch_pkg.sv
dv/rxtop/tba_rx_tail_pkg.sv
dv/rxtop/tba_rx_env_pkg.sv
dv/rxtop/tb_rx_top.sv
