-f rtl/tba_models.f
rtl/tba_pkg.sv
rtl/tba_fft_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_ram_sp.sv
rtl/tba_delay_line.sv
rtl/tba_pool.sv
rtl/tba_fft_twiddle_rom.sv
rtl/tba_fft_twiddle.sv
rtl/tba_fft_bf.sv
rtl/tba_fft_writer.sv
rtl/tba_fft.sv
rtl/tba_cpw_mul.sv
rtl/tba_mix_sin_rom.sv
rtl/tba_mix_nco.sv
rtl/tba_rxfft_rot.sv
rtl/tba_rxfft.sv
dv/unit/rxfft/tb_rxfft.sv
