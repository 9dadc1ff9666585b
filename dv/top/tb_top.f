-f rtl/tba_sim.f
dv/unit/sched/tba_sched_handoff_model.sv
dv/unit/sched/tba_sched_handoff_sva.sv
+incdir+dv/top
dv/top/tba_tb_if.sv
dv/top/tba_env_pkg.sv
dv/top/tba_bus_coverage.sv
dv/top/tb_top.sv
