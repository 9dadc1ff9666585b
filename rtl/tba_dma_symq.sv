// Open symbols of one carrier with their descriptor deadline and captured tail.
module tba_dma_symq
  import tba_pkg::*;
  import tba_dma_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  cyc_t                 i_out_time,
    input  logic     [     31:0] i_lead,       // GRID_LEAD + DESC_LEAD
    input  logic     [POS_W-1:0] i_tail_n,     // tail position after last cycle's doorbell
    input  logic                 i_running,
    input  logic                 i_kill,       // ring stops: every open symbol is answered
    input  logic                 i_sym_valid,
    input  dma_sym_t             i_sym,
    output logic                 o_space,
    input  logic                 i_pop,
    output logic                 o_valid,
    output dma_sym_t             o_sym,
    output logic                 o_cap,
    output logic                 o_dead,
    output logic     [POS_W-1:0] o_capn,
    output logic                 o_open
);

  logic     [N_SYMQ-1:0]            valid_r;
  logic     [N_SYMQ-1:0]            cap_r;
  logic     [N_SYMQ-1:0]            dead_r;
  logic     [N_SYMQ-1:0][POS_W-1:0] capn_r;
  cyc_t     [N_SYMQ-1:0]            dl_r;
  dma_sym_t [N_SYMQ-1:0]            sym_r;
  logic     [SYMQ_W-1:0]            rd_r;
  logic     [SYMQ_W-1:0]            wr_r;
  logic     [  SYMQ_W:0]            cnt_r;
  logic     [  SYMQ_W:0]            cnt_nxt;
  cyc_t                             out_time_r;

  always_ff @(posedge i_clk) begin
    out_time_r <= i_out_time;
  end

  // DEADLINE CAPTURE
  // out_time_r and i_tail_n both lag the ports by one cycle, so a tail written in the
  // cycle where i_out_time equals the deadline is inside the captured tail.
  logic [N_SYMQ-1:0] due;

  always_comb begin
    for (int unsigned k = 0; k < N_SYMQ; k++) begin
      due[k] = valid_r[k] && !cap_r[k] && !time_before(out_time_r, dl_r[k]);
    end
  end

  // QUEUE
  assign cnt_nxt = cnt_r + (SYMQ_W + 1)'(i_sym_valid) - (SYMQ_W + 1)'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      cap_r   <= '0;
      dead_r  <= '0;
      rd_r    <= '0;
      wr_r    <= '0;
      cnt_r   <= '0;
    end else begin
      cnt_r <= cnt_nxt;
      for (int unsigned k = 0; k < N_SYMQ; k++) begin
        if (due[k]) begin
          cap_r[k]  <= 1'b1;
          dead_r[k] <= !i_running;
        end
        if (i_kill) begin
          cap_r[k]  <= 1'b1;
          dead_r[k] <= 1'b1;
        end
      end
      if (i_pop) begin
        valid_r[rd_r] <= 1'b0;
        rd_r          <= rd_r + 1'b1;
      end
      if (i_sym_valid) begin
        valid_r[wr_r] <= 1'b1;
        cap_r[wr_r]   <= 1'b0;
        dead_r[wr_r]  <= 1'b0;
        wr_r          <= wr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < N_SYMQ; k++) begin
      if (due[k]) capn_r[k] <= i_tail_n;
    end
    if (i_sym_valid) begin
      sym_r[wr_r] <= i_sym;
      dl_r[wr_r]  <= i_sym.t_start - i_lead;
    end
  end

  assign o_space = (cnt_nxt < (SYMQ_W + 1)'(N_SYMQ));
  assign o_valid = valid_r[rd_r];
  assign o_sym   = sym_r[rd_r];
  assign o_cap   = cap_r[rd_r];
  assign o_dead  = dead_r[rd_r];
  assign o_capn  = capn_r[rd_r];
  assign o_open  = (cnt_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sym_valid |-> (cnt_r < (SYMQ_W + 1)'(N_SYMQ)) || i_pop)
  else $error("tba_dma_symq: symbol queue overflow");

  a_pop_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("tba_dma_symq: result for no open symbol");

  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |-> o_valid)
  else $error("tba_dma_symq: open count without a head symbol");
`endif

endmodule
