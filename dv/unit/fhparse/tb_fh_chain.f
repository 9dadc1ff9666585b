rtl/tba_pkg.sv
rtl/tba_fh_pkg.sv
rtl/tba_fh_parse_hdr.sv
rtl/tba_fh_parse_walk.sv
rtl/tba_fh_parse.sv
rtl/tba_fh_prb.sv
rtl/tba_fh_sym_tab.sv
rtl/tba_fh_sym_verdict.sv
rtl/tba_fh_sym.sv
dv/unit/fhparse/tb_fh_chain.sv
