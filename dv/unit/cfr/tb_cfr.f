rtl/tba_pkg.sv
rtl/tba_ram_sp.sv
rtl/models/fakeram7_128x64.sv
rtl/tba_delay_line.sv
rtl/tba_cfr_cordic.sv
rtl/tba_cfr_stage.sv
rtl/tba_cfr.sv
dv/unit/cfr/tb_cfr.sv
