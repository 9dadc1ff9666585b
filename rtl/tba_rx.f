rtl/tba_pkg.sv
rtl/tba_fft_pkg.sv
rtl/tba_grid_pkg.sv
rtl/tba_regs_pkg.sv
rtl/tba_rx_pkg.sv
rtl/tba_rxdma_pkg.sv
rtl/tba_ram_sp.sv
rtl/tba_ram_2p.sv
rtl/tba_delay_line.sv
rtl/tba_pool.sv
rtl/tba_rx_pool.sv
rtl/tba_regs_axil.sv
rtl/tba_cnt_bank.sv
rtl/tba_meter.sv
rtl/tba_sched_pages.sv
rtl/tba_fft_twiddle_rom.sv
rtl/tba_fft_bf.sv
rtl/tba_fft_twiddle.sv
rtl/tba_fft_writer.sv
rtl/tba_fft.sv
rtl/tba_cpw_mul.sv
rtl/tba_mix_sin_rom.sv
rtl/tba_mix_nco.sv
rtl/tba_duc_mul.sv
rtl/tba_duc_hb.sv
rtl/tba_rx_regs_car.sv
rtl/tba_rx_regs_ring.sv
rtl/tba_rx_regs.sv
rtl/tba_rx_timer.sv
rtl/tba_adc.sv
rtl/tba_ddc_mix.sv
rtl/tba_ddc_hb.sv
rtl/tba_ddc.sv
rtl/tba_prach_occ.sv
rtl/tba_prach_mix.sv
rtl/tba_prach_fir.sv
rtl/tba_rx_pages.sv
rtl/tba_prach_cap.sv
rtl/tba_prach.sv
rtl/tba_rxwin.sv
rtl/tba_rxsched_fifo.sv
rtl/tba_rxsched.sv
rtl/tba_rxfft_rot.sv
rtl/tba_rxfft.sv
rtl/tba_rxpack_fifo.sv
rtl/tba_rxpack_comp.sv
rtl/tba_rxpack.sv
rtl/tba_rxdma_in.sv
rtl/tba_rxdma_ring.sv
rtl/tba_rxdma_axi.sv
rtl/tba_rxdma.sv
rtl/tba_rx_top.sv
