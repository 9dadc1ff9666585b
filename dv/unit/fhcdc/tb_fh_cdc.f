rtl/tba_pkg.sv
rtl/tba_fh_pkg.sv
rtl/tba_sync.sv
rtl/tba_ram_2c.sv
rtl/tba_fh_cdc.sv
dv/unit/fhcdc/tba_fh_cdc_sva.sv
dv/unit/fhcdc/tba_fh_cdc_binds.sv
dv/unit/fhcdc/tb_fh_cdc.sv
