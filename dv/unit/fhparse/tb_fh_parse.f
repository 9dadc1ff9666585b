rtl/tba_pkg.sv
rtl/tba_fh_pkg.sv
rtl/tba_fh_parse_hdr.sv
rtl/tba_fh_parse_walk.sv
rtl/tba_fh_parse.sv
dv/unit/fhparse/tb_fh_parse.sv
