rtl/tba_fh_pkg.sv
rtl/tba_sync.sv
rtl/tba_ram_2c.sv
rtl/tba_fh_cdc.sv
rtl/tba_fh_parse_hdr.sv
rtl/tba_fh_parse_walk.sv
rtl/tba_fh_parse.sv
rtl/tba_fh_prb.sv
rtl/tba_fh_sym_tab.sv
rtl/tba_fh_sym_verdict.sv
rtl/tba_fh_sym.sv
rtl/tba_fh_regs.sv
