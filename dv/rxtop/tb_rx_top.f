-f rtl/tba_models.f
-f rtl/tba_rx.f
+incdir+dv/top
+incdir+dv/rxtop
dv/top/tba_tb_if.sv
dv/rxtop/tba_rx_tb_if.sv
dv/rxtop/tba_rx_axi_sva.sv
dv/rxtop/tba_rx_watch_pkg.sv
dv/rxtop/tba_rx_tail_pkg.sv
dv/rxtop/tba_rx_env_pkg.sv
dv/rxtop/tba_rx_pool_sva.sv
dv/unit/rxdma/tba_rxdma_order_model.sv
dv/unit/rxdma/tba_rxdma_order_sva.sv
dv/unit/rxdma/tba_rxdma_binds.sv
dv/rxtop/tba_rx_binds.sv
dv/unit/rxsched/tba_rxsched_model.sv
dv/unit/rxsched/tba_rxsched_sva.sv
dv/unit/rxsched/tba_rxsched_admit_sva.sv
dv/unit/rxsched/tba_rxsched_binds.sv
dv/unit/rxsched/tba_rxsched_prach_binds.sv
dv/rxtop/tba_rx_pool_watch.sv
dv/rxtop/tba_rx_tail_watch.sv
dv/rxtop/tba_rx_prach_watch.sv
dv/rxtop/tb_rx_top.sv
