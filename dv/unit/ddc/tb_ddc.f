rtl/tba_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_duc_mul.sv
rtl/tba_duc_hb.sv
rtl/tba_mix_sin_rom.sv
rtl/tba_mix_nco.sv
rtl/tba_ddc_mix.sv
rtl/tba_ddc_hb.sv
rtl/tba_ddc.sv
dv/unit/ddc/tb_ddc.sv
