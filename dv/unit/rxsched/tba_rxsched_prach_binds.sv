// Admission checker bound into the PRACH unit, whose capture pushes into the scheduler's PRACH queue.
bind tba_prach tba_rxsched_admit_sva #(
    .DEPTH(RX_PRACH_QUEUE),
    .NAME ("tba_prach")
) u_admit_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
    .i_admit(4'(u_cap.first_admit ? N_ANT : 0) + 4'(u_cap.next_admit ? N_ANT : 0)),
    .i_room (i_prach_room),
    .i_push (o_job_valid)
);
