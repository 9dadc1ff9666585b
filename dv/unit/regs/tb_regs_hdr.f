rtl/tba_pkg.sv
rtl/tba_regs_pkg.sv
rtl/tba_regs_axil.sv
rtl/tba_cnt_bank.sv
rtl/tba_regs_cnt.sv
rtl/tba_regs_tbl.sv
rtl/tba_regs.sv
rtl/tba_dma_regs.sv
dv/unit/regs/tb_regs_hdr.sv
dv/unit/regs/tba_regs_hdr.c
