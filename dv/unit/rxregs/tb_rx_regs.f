rtl/tba_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_regs_pkg.sv
rtl/tba_regs_axil.sv
rtl/tba_cnt_bank.sv
rtl/tba_rx_regs_car.sv
rtl/tba_rx_regs_ring.sv
rtl/tba_rx_regs.sv
dv/unit/rxregs/tb_rx_regs.sv
