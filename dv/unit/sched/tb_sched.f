rtl/tba_pkg.sv
rtl/tba_ram_2p.sv
rtl/tba_sched_pages.sv
rtl/tba_sched_edf.sv
rtl/tba_sched_handoff.sv
rtl/tba_sched.sv
dv/unit/sched/tba_sched_handoff_model.sv
dv/unit/sched/tba_sched_handoff_sva.sv
dv/unit/sched/tb_sched.sv
