-f rtl/tba.f
rtl/tba_rx_pkg.sv
rtl/tba_rx_regs.sv
rtl/tba_rx_timer.sv
rtl/tba_adc.sv
rtl/tba_ddc_mix.sv
rtl/tba_ddc_hb.sv
rtl/tba_ddc.sv
rtl/tba_rxwin.sv
rtl/tba_rxsched.sv
rtl/tba_rxfft.sv
rtl/tba_rxpack.sv
rtl/tba_rxdma.sv
rtl/tba_rx_top.sv
