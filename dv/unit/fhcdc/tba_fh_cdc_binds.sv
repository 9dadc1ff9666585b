// Entry order and frame checker bound into the stream FIFO.
bind tba_fh_cdc tba_fh_cdc_sva #(
    .DEPTH(DEPTH)
) u_cdc_sva (
    .i_fh_clk  (i_fh_clk),
    .i_fh_rst_n(i_fh_rst_n),
    .i_in_valid(in_valid_r),
    .i_in_last (in_last_r),
    .i_wr_en   (wr_en),
    .i_wr_beat (wr_data),
    .i_fh_run  (fh_run_nxt),
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_rd_en   (rd_en),
    .i_rd_beat (rd_beat),
    .i_core_run(core_run_nxt),
    .i_valid   (o_valid),
    .i_beat    (o_beat),
    .i_ready   (i_ready)
);
