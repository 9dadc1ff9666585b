// Formal harness of scheduler progress with short deadlines and a sixteen-page pool.
module tba_sched_progress_fv
  import tba_pkg::*;
(
    input logic                i_clk,
    input cyc_t                i_out_time,
    input logic                i_rec_valid,
    input sym_rec_t            i_rec,
    input logic                i_flush,
    input logic [N_CAR-1:0]    i_abort,
    input logic                i_sym_ready,
    input logic                i_desc_res_valid,
    input desc_res_t           i_desc_res,
    input logic                i_grid_done_valid,
    input job_id_t             i_grid_done,
    input logic                i_grid_err_valid,
    input job_id_t             i_grid_err,
    input logic                i_job_start_ready,
    input logic                i_job_done_valid,
    input job_id_t             i_job_done,
    input logic                i_play_ready,
    input logic                i_page_free_valid,
    input logic [PAGE_W-1:0]   i_page_free
);

  localparam int unsigned GRID_LEAD_FV = 24;
  localparam int unsigned START_LEAD_FV = 8;
  localparam int unsigned LOOKAHEAD_FV = 40;

  logic      rst_n = 1'b0;
  cyc_t      last_time;
  logic      busy;
  logic      sym_valid;
  dma_sym_t  sym;
  logic      zero_valid;
  job_zero_t zero;
  logic      start_valid;
  ifft_job_t start;
  logic      play_valid;
  play_t     play;
  evt_t      evt;

  always_ff @(posedge i_clk) begin
    rst_n     <= 1'b1;
    last_time <= i_out_time;
  end

  // Output time counts one per cycle, records come LOOKAHEAD_FV ahead of
  // their start, and a start is taken in the cycle it is offered. Every other
  // input is free.
  always_comb begin
    if (rst_n) assume (i_out_time == last_time + 32'd1);
    if (i_rec_valid) assume (i_rec.t_start == i_out_time + cyc_t'(LOOKAHEAD_FV));
    if (start_valid) assume (i_job_start_ready);
  end

  tba_sched #(
      .GRID_LEAD_CYC (GRID_LEAD_FV),
      .START_LEAD_CYC(START_LEAD_FV),
      .POOL_PAGES    (16)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_out_time       (i_out_time),
      .i_rec_valid      (i_rec_valid),
      .i_rec            (i_rec),
      .i_flush          (i_flush),
      .i_abort          (i_abort),
      .o_busy           (busy),
      .o_sym_valid      (sym_valid),
      .o_sym            (sym),
      .i_sym_ready      (i_sym_ready),
      .i_desc_res_valid (i_desc_res_valid),
      .i_desc_res       (i_desc_res),
      .i_grid_done_valid(i_grid_done_valid),
      .i_grid_done      (i_grid_done),
      .i_grid_err_valid (i_grid_err_valid),
      .i_grid_err       (i_grid_err),
      .o_job_zero_valid (zero_valid),
      .o_job_zero       (zero),
      .o_job_start_valid(start_valid),
      .o_job_start      (start),
      .i_job_start_ready(i_job_start_ready),
      .i_job_done_valid (i_job_done_valid),
      .i_job_done       (i_job_done),
      .o_play_valid     (play_valid),
      .o_play           (play),
      .i_play_ready     (i_play_ready),
      .i_page_free_valid(i_page_free_valid),
      .i_page_free      (i_page_free),
      .o_evt            (evt)
  );

endmodule
