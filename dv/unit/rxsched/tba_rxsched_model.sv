// Bookkeeping model of the receive scheduler's jobs, from each push to its hand-off or its drop in a flush.
module tba_rxsched_model
  import tba_pkg::*;
  import tba_rx_pkg::*;
#(
    parameter int unsigned PTR_W = 5  // model queue of 2^PTR_W jobs per kind
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // pushes of the window and PRACH units
    input logic    i_sym_push,
    input rx_job_t i_sym_job,
    input logic    i_prach_push,
    input rx_job_t i_prach_job,

    // output register loads and drops inside the scheduler
    input logic i_load_sym,
    input logic i_load_prach,
    input logic i_drop,
    input logic i_drain_ret,

    // hand-off to the FFT
    input logic i_hand,

    // jobs of each kind pushed and neither handed off nor dropped
    output logic    [PTR_W:0] o_sym_live,
    output logic    [PTR_W:0] o_prach_live,
    // of those, jobs not yet in the output register
    output logic    [PTR_W:0] o_sym_wait,
    output logic    [PTR_W:0] o_prach_wait,
    // the same, as they stood in the cycle before
    output logic    [PTR_W:0] o_sym_wait_d,
    output logic    [PTR_W:0] o_prach_wait_d,
    // job the output register must hold
    output logic              o_out_held,
    output logic              o_out_prach,
    output rx_job_t           o_out_job,
    output logic              o_out_doomed,
    // pages returned for the job being dropped, and its page count
    output logic    [    4:0] o_drain_cnt,
    output logic    [    4:0] o_out_pages,
    // some live job was taken by a flush, some was not
    output logic              o_doomed_any,
    output logic              o_fresh_any
);

  localparam int unsigned N_ENTRY = 1 << PTR_W;

  // QUEUES
  // Each kind keeps its jobs in push order. Entries from rd to ld are in the
  // output register (at most one), entries from ld to wr wait in the queue.
  // A flush takes every live job and every job pushed while it is high,
  // which are always the oldest ones, so a count marks them.
  rx_job_t [N_ENTRY-1:0] sym_q_r;
  rx_job_t [N_ENTRY-1:0] prach_q_r;
  logic    [    PTR_W:0] sym_doom_r;  // oldest live jobs that a flush took
  logic    [    PTR_W:0] prach_doom_r;
  logic    [  PTR_W-1:0] sym_wr_r;
  logic    [  PTR_W-1:0] sym_ld_r;
  logic    [  PTR_W-1:0] sym_rd_r;
  logic    [  PTR_W-1:0] prach_wr_r;
  logic    [  PTR_W-1:0] prach_ld_r;
  logic    [  PTR_W-1:0] prach_rd_r;
  logic                  out_held_r;
  logic                  out_prach_r;
  logic    [        4:0] drain_cnt_r;
  logic    [    PTR_W:0] sym_wait_d_r;
  logic    [    PTR_W:0] prach_wait_d_r;
  logic                  leave;
  logic                  sym_leave;
  logic                  prach_leave;
  logic    [    PTR_W:0] sym_live_nxt;
  logic    [    PTR_W:0] prach_live_nxt;

  assign leave = i_hand || i_drop;
  assign sym_leave = leave && out_held_r && !out_prach_r;
  assign prach_leave = leave && out_held_r && out_prach_r;
  assign sym_live_nxt = o_sym_live + (PTR_W + 1)'(i_sym_push) - (PTR_W + 1)'(sym_leave);
  assign prach_live_nxt = o_prach_live + (PTR_W + 1)'(i_prach_push) - (PTR_W + 1)'(prach_leave);

  function automatic logic [4:0] page_count(input rx_job_t job);
    return job.lost ? 5'd0 : (job.prach ? 5'(PRACH_PAGES) : 5'(PAGES_PER_SYM));
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_sym_push) begin
      sym_q_r[sym_wr_r] <= i_sym_job;
    end
    if (i_prach_push) begin
      prach_q_r[prach_wr_r] <= i_prach_job;
    end
  end

  // POINTERS AND FLUSH MARKS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_wr_r       <= '0;
      sym_ld_r       <= '0;
      sym_rd_r       <= '0;
      prach_wr_r     <= '0;
      prach_ld_r     <= '0;
      prach_rd_r     <= '0;
      sym_doom_r     <= '0;
      prach_doom_r   <= '0;
      out_held_r     <= 1'b0;
      out_prach_r    <= 1'b0;
      drain_cnt_r    <= '0;
      sym_wait_d_r   <= '0;
      prach_wait_d_r <= '0;
    end else begin
      if (i_sym_push) begin
        sym_wr_r <= sym_wr_r + 1'b1;
      end
      if (i_prach_push) begin
        prach_wr_r <= prach_wr_r + 1'b1;
      end
      if (i_flush) begin
        sym_doom_r   <= sym_live_nxt;
        prach_doom_r <= prach_live_nxt;
      end else begin
        sym_doom_r   <= sym_doom_r - (PTR_W + 1)'(sym_leave && (sym_doom_r != '0));
        prach_doom_r <= prach_doom_r - (PTR_W + 1)'(prach_leave && (prach_doom_r != '0));
      end

      if (sym_leave) begin
        sym_rd_r <= sym_rd_r + 1'b1;
      end
      if (prach_leave) begin
        prach_rd_r <= prach_rd_r + 1'b1;
      end
      if (i_load_sym) begin
        sym_ld_r <= sym_ld_r + 1'b1;
      end
      if (i_load_prach) begin
        prach_ld_r <= prach_ld_r + 1'b1;
      end

      if (i_load_sym || i_load_prach) begin
        out_held_r  <= 1'b1;
        out_prach_r <= i_load_prach;
      end else if (leave) begin
        out_held_r <= 1'b0;
      end

      if (leave) begin
        drain_cnt_r <= '0;
      end else if (i_drain_ret) begin
        drain_cnt_r <= drain_cnt_r + 1'b1;
      end

      sym_wait_d_r   <= o_sym_wait;
      prach_wait_d_r <= o_prach_wait;
    end
  end

  // OUTPUTS
  assign o_sym_live     = (PTR_W + 1)'(PTR_W'(sym_wr_r - sym_rd_r));
  assign o_prach_live   = (PTR_W + 1)'(PTR_W'(prach_wr_r - prach_rd_r));
  assign o_sym_wait     = (PTR_W + 1)'(PTR_W'(sym_wr_r - sym_ld_r));
  assign o_prach_wait   = (PTR_W + 1)'(PTR_W'(prach_wr_r - prach_ld_r));
  assign o_sym_wait_d   = sym_wait_d_r;
  assign o_prach_wait_d = prach_wait_d_r;
  assign o_out_held     = out_held_r;
  assign o_out_prach    = out_prach_r;
  assign o_out_job      = out_prach_r ? prach_q_r[prach_rd_r] : sym_q_r[sym_rd_r];
  assign o_out_doomed   = out_prach_r ? (prach_doom_r != '0) : (sym_doom_r != '0);
  assign o_drain_cnt    = drain_cnt_r;
  assign o_out_pages    = page_count(o_out_job);

  assign o_doomed_any   = (sym_doom_r != '0) || (prach_doom_r != '0);
  assign o_fresh_any    = (sym_doom_r != o_sym_live) || (prach_doom_r != o_prach_live);

endmodule
