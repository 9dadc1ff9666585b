rtl/tba_pkg.sv
rtl/tba_grid_pkg.sv
rtl/tba_fh_pkg.sv
rtl/tba_ram_sp.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_256x34.sv
rtl/models/fakeram7_64x256.sv
rtl/tba_grid_comp.sv
rtl/tba_grid_rd.sv
rtl/tba_grid.sv
rtl/tba_fh_prb.sv
dv/unit/fhprb/tb_fh_prb.sv
