// Grant and commit checker bound into the fronthaul symbol unit.
bind tba_fh_sym tba_fh_sym_sva #(
    .SEAL_LEAD_CYC(SEAL_LEAD_CYC)
) u_sym_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_out_time       (i_out_time),
    .i_flush          (i_flush),
    .i_sym_valid      (i_sym_valid),
    .i_sym            (i_sym),
    .i_sym_ready      (o_sym_ready),
    .i_grid_done_valid(o_grid_done_valid),
    .i_grid_done      (o_grid_done),
    .i_grid_err_valid (o_grid_err_valid),
    .i_grid_err       (o_grid_err),
    .i_job_zero_valid (i_job_zero_valid),
    .i_job_zero       (i_job_zero),
    .i_slot_free      (i_slot_free),
    .i_rb_written     (o_rb_written),
    .i_hdr_valid      (i_hdr_valid),
    .i_hdr            (i_hdr),
    .i_hdr_res_valid  (o_hdr_res_valid),
    .i_hdr_res        (o_hdr_res),
    .i_claim_valid    (i_claim_valid),
    .i_claim          (i_claim),
    .i_claim_ready    (o_claim_ready),
    .i_claim_write    (o_claim_write)
);
