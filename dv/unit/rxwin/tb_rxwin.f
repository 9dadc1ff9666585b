rtl/tba_pkg.sv
rtl/tba_rx_pkg.sv
rtl/models/fakeram7_256x32.sv
rtl/tba_ram_sp.sv
rtl/tba_ram_2p.sv
rtl/tba_pool.sv
rtl/tba_sched_pages.sv
rtl/tba_rxsched_fifo.sv
rtl/tba_rxsched.sv
rtl/tba_rx_pages.sv
rtl/tba_rxwin.sv
dv/rxtop/tba_rx_pool_sva.sv
dv/unit/rxsched/tba_rxsched_model.sv
dv/unit/rxsched/tba_rxsched_sva.sv
dv/unit/rxsched/tba_rxsched_admit_sva.sv
dv/unit/rxsched/tba_rxsched_binds.sv
dv/unit/rxwin/tb_rxwin.sv
