// Formal harness of scheduler progress on the full job table with free sub-blocks.
module tba_sched_progress_fv
  import tba_pkg::*;
(
    input logic                   i_clk,
    input cyc_t                   i_out_time,
    input logic                   i_rec_valid,
    input sym_rec_t               i_rec,
    input logic                   i_flush,
    input logic      [ N_CAR-1:0] i_abort,
    input logic                   i_sym_ready,
    input logic                   i_desc_res_valid,
    input desc_res_t              i_desc_res,
    input logic                   i_grid_done_valid,
    input job_id_t                i_grid_done,
    input logic                   i_grid_err_valid,
    input job_id_t                i_grid_err,
    input logic                   i_job_start_ready,
    input logic                   i_job_done_valid,
    input job_id_t                i_job_done,
    input logic                   i_play_ready,
    input logic                   i_page_free_valid,
    input logic      [PAGE_W-1:0] i_page_free
);

  // LEADS
  // The proof runs with the product leads. The cover run shortens them so
  // that a start, a late grid and a late start are reached in a few steps.
`ifdef FV_SHORT_LEADS
  localparam int unsigned GRID_LEAD_FV = 6;
  localparam int unsigned START_LEAD_FV = 2;
  localparam int unsigned LOOKAHEAD_FV = 10;
`else
  localparam int unsigned GRID_LEAD_FV = GRID_LEAD;
  localparam int unsigned START_LEAD_FV = START_LEAD;
  localparam int unsigned LOOKAHEAD_FV = LOOKAHEAD;
`endif
  // Least record lead that leaves the deadline pipeline its three cycles
  localparam int unsigned REC_LEAD_MIN = START_LEAD_FV + 3;

  // The order run narrows the compared time to 8 bits to keep the solver fast
`ifdef FV_ORDER
  localparam int unsigned TIME_W_FV = 8;
`else
  localparam int unsigned TIME_W_FV = $bits(cyc_t);
`endif

  logic      rst_n = 1'b0;
  cyc_t      last_time;
  cyc_t      rec_lead;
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

  // ENVIRONMENT
  // Output time counts one per cycle and wraps. A record arrives between
  // REC_LEAD_MIN and LOOKAHEAD_FV cycles ahead of its start, in any order,
  // or exactly LOOKAHEAD_FV ahead as from the timer in the order run. A
  // start is taken in the cycle it is offered. Every other input is free.
  assign rec_lead = i_rec.t_start - i_out_time;

  always_comb begin
    if (rst_n) assume (i_out_time == last_time + 32'd1);
`ifdef FV_ORDER
    if (i_rec_valid) assume (rec_lead == cyc_t'(LOOKAHEAD_FV));
`else
    if (i_rec_valid)
      assume ((rec_lead >= cyc_t'(REC_LEAD_MIN)) && (rec_lead <= cyc_t'(LOOKAHEAD_FV)));
`endif
    if (start_valid) assume (i_job_start_ready);
  end

`ifdef FV_ORDER
  // START ORDER
  // Lemmas for the induction: the registered time, the pending record, the
  // window of a waiting symbol's start, and waiting symbols of one carrier in
  // table order with rising start times (a_wait_order in simulation).
  typedef logic [TIME_W_FV-1:0] tm_t;

  tm_t                         now_fv;
  logic [N_CAR-1:0][N_SEQ-1:0] sym_waits;
  logic                        window_ok;
  logic                        order_ok;
  logic                        rec_ok;

  assign now_fv = tm_t'(i_out_time);

  always_comb begin
    window_ok = 1'b1;
    order_ok  = 1'b1;
    for (int car = 0; car < N_CAR; car++) begin
      for (int seq = 0; seq < N_SEQ; seq++) begin
        tm_t lead;
        sym_waits[car][seq] = |u_dut.wait_map[car][seq];
        lead = tm_t'(u_dut.sym_t_r[car*N_SEQ+seq]) - now_fv;
        if (sym_waits[car][seq] && ((lead < tm_t'(START_LEAD_FV)) || (lead > tm_t'(LOOKAHEAD_FV - 2))))
          window_ok = 1'b0;
      end
      for (int older = 0; older < N_SEQ; older++) begin
        for (int newer = 0; newer < N_SEQ; newer++) begin
          tm_t t_older;
          tm_t t_newer;
          t_older = tm_t'(u_dut.sym_t_r[car*N_SEQ+older]);
          t_newer = tm_t'(u_dut.sym_t_r[car*N_SEQ+newer]);
          if (sym_waits[car][older] && sym_waits[car][newer]
              && (SEQ_W'(older - u_dut.next_seq_r[car]) < SEQ_W'(newer - u_dut.next_seq_r[car]))
              && !($signed(
                  t_older - t_newer
              ) < 0))
            order_ok = 1'b0;
        end
      end
    end
    rec_ok = !u_dut.rec_valid_r || (tm_t'(u_dut.rec_r.t_start) == now_fv + tm_t'(LOOKAHEAD_FV - 1));
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      h_now : assert (u_dut.now_r == tm_t'(last_time));
      h_rec : assert (rec_ok);
      h_window : assert (window_ok);
      h_order : assert (order_ok);
      p_edf_order : assert (!u_dut.issue || u_dut.edf_ok);
    end
  end
`endif

  // REACHABILITY
  always @(posedge i_clk) begin
    if (rst_n) begin
      c_start : cover (start_valid);
      c_grid_late : cover (evt.grid_late);
      c_start_late : cover (evt.late_sym);
    end
  end

  tba_sched #(
      .GRID_LEAD_CYC (GRID_LEAD_FV),
      .START_LEAD_CYC(START_LEAD_FV),
      .TIME_W        (TIME_W_FV)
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
