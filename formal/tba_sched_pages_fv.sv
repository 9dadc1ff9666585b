// Formal harness of the page allocator at eight pages and two pages per job.
module tba_sched_pages_fv (
    input logic       i_clk,
    input logic       i_take,
    input logic       i_free_valid,
    input logic [2:0] i_free_page,
    input logic       i_ret_valid,
    input logic [2:0] i_ret_page
);

  logic            rst_n = 1'b0;
  logic            ready;
  logic [1:0][2:0] pages;
  logic            ret_ready;
  logic [3:0]      free_cnt;
  logic            bad_free;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end

  // A job takes pages only when a whole set is staged; frees are unconstrained
  always_comb begin
    if (!ready) assume (!i_take);
  end

  tba_sched_pages #(
      .N_PAGES(8),
      .PER_JOB(2),
      .ID_W   (3)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .o_ready     (ready),
      .o_pages     (pages),
      .i_take      (i_take),
      .i_free_valid(i_free_valid),
      .i_free_page (i_free_page),
      .i_ret_valid (i_ret_valid),
      .i_ret_page  (i_ret_page),
      .o_ret_ready (ret_ready),
      .o_free_cnt  (free_cnt),
      .o_bad_free  (bad_free)
  );

endmodule
