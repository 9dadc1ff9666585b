rtl/tba_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_meter.sv
rtl/tba_rx_timer.sv
rtl/tba_adc.sv
dv/unit/rxtimer/tb_rx_timer.sv
