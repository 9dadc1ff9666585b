-f rtl/tba_fh_sim.f
+incdir+dv/top
+incdir+dv/fhtop
dv/top/tba_tb_if.sv
dv/fhtop/tba_fh_if.sv
dv/fhtop/tba_fh_env_pkg.sv
dv/fhtop/tb_fh_top.sv
