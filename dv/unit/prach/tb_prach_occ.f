rtl/tba_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_prach_occ.sv
dv/unit/prach/tb_prach_occ.sv
