rtl/tba_pkg.sv
rtl/tba_fh_pkg.sv
rtl/tba_fh_sym_tab.sv
rtl/tba_fh_sym_verdict.sv
rtl/tba_fh_sym.sv
dv/unit/fhsym/tba_fh_sym_sva.sv
dv/unit/fhsym/tba_fh_sym_binds.sv
dv/unit/fhsym/tb_fh_sym.sv
