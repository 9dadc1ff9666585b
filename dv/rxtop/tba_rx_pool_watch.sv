// Job and page events of the receive pool, noted for the pool tests.
module tba_rx_pool_watch
  import tba_rx_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_take,
    input logic    i_prach_take,
    input logic    i_sym_push,
    input rx_job_t i_sym_job,
    input logic    i_prach_push,
    input rx_job_t i_prach_job,
    input logic    i_fft_take,
    input rx_job_t i_fft_job,
    input logic    i_pack_take,
    input rx_job_t i_pack_job,
    input logic    [RX_PAGE_W:0] i_free_cnt
);
  import tba_rx_watch_pkg::*;

  longint cycle = 0;  // as the testbench's cycle count

  always @(posedge i_clk) begin
    if (on && i_rst_n === 1'b1) begin
      int given_out;  // by the scheduler's free count
      if (i_sym_push) pushes.push_back(note(cycle, i_sym_job));
      if (i_prach_push) pushes.push_back(note(cycle, i_prach_job));
      if (i_fft_take) fft_takes.push_back(note(cycle, i_fft_job));
      if (i_pack_take) pack_takes.push_back(note(cycle, i_pack_job));
      if (i_take && i_prach_take) prach_page_takes.push_back(cycle);
      given_out = RX_N_PAGE - int'(i_free_cnt);
      if (given_out != in_use) begin
        in_use = given_out;
        in_use_at.push_back(cycle);
        in_use_val.push_back(in_use);
        if (in_use > in_use_most) begin
          in_use_most = in_use;
          in_use_most_at = cycle;
        end
      end
    end
    cycle <= cycle + 1;
  end
endmodule

bind tba_rx_top tba_rx_pool_watch u_pool_watch (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_take      (page_ready && (win_take || prach_take)),
    .i_prach_take(prach_take && !win_take),
    .i_sym_push  (win_job_valid),
    .i_sym_job   (win_job),
    .i_prach_push(prach_job_valid),
    .i_prach_job (prach_job),
    .i_fft_take  (fft_job_valid && fft_job_ready),
    .i_fft_job   (fft_job),
    .i_pack_take (done_valid && done_ready),
    .i_pack_job  (done),
    .i_free_cnt  (u_sched.o_free_cnt)
);
