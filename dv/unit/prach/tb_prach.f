rtl/tba_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_ram_2p.sv
rtl/tba_duc_mul.sv
rtl/tba_duc_hb.sv
rtl/tba_mix_sin_rom.sv
rtl/tba_mix_nco.sv
rtl/tba_ddc_hb.sv
rtl/tba_prach_mix.sv
rtl/tba_prach_fir.sv
rtl/tba_rx_pages.sv
rtl/tba_prach_cap.sv
rtl/tba_prach.sv
dv/unit/prach/tb_prach.sv
