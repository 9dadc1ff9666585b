rtl/tba_pkg.sv
rtl/tba_fh_pkg.sv
-v $TBA_CELL_VERILOG/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_INVBUF_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_AO_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_OA_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_SEQ_RVT_TT_220101.v
-v $TBA_CELL_VERILOG/empty.v
-f rtl/tba_models.f
$TBA_GATE_NETLIST
+incdir+dv/top
+incdir+dv/fhtop
dv/top/tba_tb_if.sv
dv/fhtop/tba_fh_if.sv
dv/fhtop/tba_fh_env_pkg.sv
dv/fhtop/tb_fh_top.sv
