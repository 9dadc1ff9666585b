-f rtl/tba_models.f
rtl/tba_pkg.sv
rtl/tba_dma_pkg.sv
rtl/tba_fft_pkg.sv
rtl/tba_grid_pkg.sv
rtl/tba_cpw_pkg.sv
rtl/tba_ram_sp.sv
rtl/tba_ram_2p.sv
rtl/tba_delay_line.sv
rtl/tba_pool.sv
rtl/tba_regs_pkg.sv
rtl/tba_regs_axil.sv
rtl/tba_cnt_bank.sv
rtl/tba_regs_cnt.sv
rtl/tba_regs_tbl.sv
rtl/tba_regs.sv
rtl/tba_timer.sv
rtl/tba_dma_ring.sv
rtl/tba_dma_symq.sv
rtl/tba_dma_grid.sv
rtl/tba_dma_wr.sv
rtl/tba_dma.sv
rtl/tba_dma_regs.sv
rtl/tba_grid_comp.sv
rtl/tba_grid_rd.sv
rtl/tba_grid.sv
rtl/tba_sched_pages.sv
rtl/tba_sched_edf.sv
rtl/tba_sched_handoff.sv
rtl/tba_sched.sv
rtl/tba_fft_twiddle_rom.sv
rtl/tba_fft_twiddle.sv
rtl/tba_fft_bf.sv
rtl/tba_fft_writer.sv
rtl/tba_fft.sv
rtl/tba_cpw_mul.sv
rtl/tba_cpw_window.sv
rtl/tba_cpw_queue.sv
rtl/tba_cpw_bank.sv
rtl/tba_cpw.sv
rtl/tba_duc_mul.sv
rtl/tba_duc_hb.sv
rtl/tba_duc_hb1.sv
rtl/tba_duc.sv
rtl/tba_mix_sin_rom.sv
rtl/tba_mix_nco.sv
rtl/tba_mix_delay.sv
rtl/tba_mix.sv
rtl/tba_cfr_cordic.sv
rtl/tba_cfr_stage.sv
rtl/tba_cfr.sv
rtl/tba_meter.sv
rtl/tba_dac.sv
rtl/tba_dl_core.sv
rtl/tba_fh_pkg.sv
rtl/tba_fh_parse_hdr.sv
rtl/tba_fh_parse_walk.sv
rtl/tba_sync.sv
rtl/tba_ram_2c.sv
rtl/tba_fh_cdc.sv
rtl/tba_fh_parse.sv
rtl/tba_fh_prb.sv
rtl/tba_fh_sym_tab.sv
rtl/tba_fh_sym_verdict.sv
rtl/tba_fh_sym.sv
rtl/tba_fh_regs.sv
rtl/tba_fh_top.sv
