rtl/tba_pkg.sv
rtl/tba_ram_sp.sv
rtl/tba_ram_2p.sv
rtl/models/fakeram7_128x64.sv
rtl/tba_mix_sin_rom.sv
rtl/tba_mix_nco.sv
rtl/tba_mix_delay.sv
rtl/tba_mix.sv
dv/unit/mix/tb_mix.sv
