rtl/tba_pkg.sv
rtl/tba_timer.sv
dv/unit/timer/tb_timer.sv
