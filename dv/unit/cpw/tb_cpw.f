rtl/tba_pkg.sv
rtl/tba_cpw_pkg.sv
rtl/models/fakeram7_256x32.sv
rtl/tba_ram_sp.sv
rtl/tba_pool.sv
rtl/tba_cpw_mul.sv
rtl/tba_cpw_window.sv
rtl/tba_cpw_queue.sv
rtl/tba_cpw_bank.sv
rtl/tba_cpw.sv
dv/unit/cpw/tb_cpw.sv
