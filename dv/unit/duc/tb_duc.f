rtl/tba_pkg.sv
rtl/tba_duc_mul.sv
rtl/tba_duc_hb.sv
rtl/tba_duc_hb1.sv
rtl/tba_duc.sv
dv/unit/duc/tb_duc.sv
