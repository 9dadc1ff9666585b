// Job checker bound into the receive scheduler, admission checker into the window unit.
bind tba_rxsched tba_rxsched_sva u_job_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_sym_push   (i_sym_job_valid),
    .i_sym_job    (i_sym_job),
    .i_prach_push (i_prach_job_valid),
    .i_prach_job  (i_prach_job),
    .i_sym_tail   (i_sym_tail),
    .i_job_valid  (o_job_valid),
    .i_job        (o_job),
    .i_job_ready  (i_job_ready),
    .i_sym_room   (o_sym_room),
    .i_prach_room (o_prach_room),
    .i_busy       (o_busy),
    .i_load_sym   (load_sym),
    .i_load_prach (load_prach),
    .i_out_valid  (out_valid_r),
    .i_drain      (drain_r),
    .i_drop       (drain_last),
    .i_drain_ret  (drain_ret_valid && drain_ret_ready),
    .i_drain_page (drain_ret_page),
    .i_sym_count  (sym_count),
    .i_prach_count(prach_count),
    .i_sym_pop    (sym_pop),
    .i_prach_pop  (prach_pop),
    .i_sym_head   (sym_valid),
    .i_prach_head (prach_valid),
    .i_drain_offer(drain_ret_valid),
    .i_drain_idx  (drain_idx_r),
    .i_drain_pages(drain_pages)
);

bind tba_rxwin tba_rxsched_admit_sva #(
    .DEPTH(RX_SYM_QUEUE),
    .NAME ("tba_rxwin")
) u_admit_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
    .i_admit(arm_admit ? 4'(N_ANT) : 4'd0),
    .i_room (i_sym_room),
    .i_push (o_job_valid)
);
