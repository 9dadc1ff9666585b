rtl/tba_pkg.sv
-v $TBA_CELL_VERILOG/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_INVBUF_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_AO_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_OA_RVT_TT_201020.v
-v $TBA_CELL_VERILOG/asap7sc7p5t_SEQ_RVT_TT_220101.v
-v $TBA_CELL_VERILOG/empty.v
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_256x34.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_64x256.sv
$TBA_GATE_NETLIST
dv/gate/tba_gate_check_pkg.sv
dv/gate/tb_gate_fh_reset.sv
