rtl/tba_pkg.sv
rtl/tba_fh_pkg.sv
rtl/tba_sync.sv
rtl/tba_ram_2c.sv
rtl/tba_fh_cdc.sv
dv/unit/fhcdc/tb_fh_cdc.sv
