rtl/tba_pkg.sv
rtl/tba_regs.sv
dv/unit/regs/tb_regs.sv
