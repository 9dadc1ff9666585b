rtl/tba_pkg.sv
rtl/tba_fft_pkg.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_256x34.sv
rtl/models/fakeram7_64x256.sv
rtl/tba_ram_sp.sv
rtl/tba_delay_line.sv
rtl/tba_fft_twiddle_rom.sv
rtl/tba_fft_bf.sv
rtl/tba_fft_twiddle.sv
rtl/tba_fft_writer.sv
rtl/tba_fft.sv
dv/unit/fft/tb_fft.sv
