rtl/tba_pkg.sv
rtl/tba_ram_sp.sv
rtl/tba_ram_2p.sv
rtl/tba_delay_line.sv
rtl/tba_pool.sv
rtl/tba_top.sv
