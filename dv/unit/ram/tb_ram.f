rtl/tba_pkg.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_256x34.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_64x256.sv
rtl/tba_ram_sp.sv
rtl/tba_ram_2p.sv
rtl/tba_delay_line.sv
rtl/tba_pool.sv
dv/unit/ram/tb_ram.sv
