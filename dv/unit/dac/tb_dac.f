rtl/tba_pkg.sv
rtl/tba_meter.sv
rtl/tba_dac.sv
dv/unit/dac/tb_dac.sv
