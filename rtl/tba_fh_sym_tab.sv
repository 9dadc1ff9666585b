// Open symbols of both carriers with their tags, RB counts and seal flags.
module tba_fh_sym_tab
  import tba_pkg::*;
  import tba_fh_pkg::*;
#(
    parameter int unsigned SEAL_LEAD_CYC = SEAL_LEAD
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  cyc_t                                               i_out_time,
    input  logic                                               i_flush,
    input  logic                                               i_sym_valid,
    input  dma_sym_t                                           i_sym,
    output logic                                               o_sym_ready,
    output logic                                               o_desc_res_valid,
    output desc_res_t                                          o_desc_res,
    input  logic                [N_CAR-1:0][N_SEQ-1:0]         i_close,
    output logic                [N_CAR-1:0][N_SEQ-1:0]         o_open,
    output logic                [N_CAR-1:0][N_SEQ-1:0]         o_arrive,
    output logic                [N_CAR-1:0][N_SEQ-1:0]         o_sealed,
    output fh_tag_t             [N_CAR-1:0][N_SEQ-1:0]         o_tag,
    output logic                [N_CAR-1:0][N_SEQ-1:0][RB_W-1:0] o_n_rb,
    output logic                [N_CAR-1:0][SEQ_W-1:0]         o_next_seq,      // oldest entry first
    output logic                [N_CAR-1:0]                    o_newest_valid,
    output fh_tag_t             [N_CAR-1:0]                    o_newest_tag,
    output logic                                               o_flushing
);

  // INTAKE
  // A request on the port in the flush cycle or the next one was made before
  // the flush, so it is answered and dropped.
  logic                                  flush_r;
  logic                                  discard;
  logic                                  take;
  logic [N_CAR-1:0][N_SEQ-1:0]           open_r;
  logic [N_CAR-1:0][N_SEQ-1:0]           sealed_r;
  logic [N_CAR-1:0][N_SEQ-1:0]           arrive;
  cyc_t [N_CAR-1:0][N_SEQ-1:0]           t_start_r;
  fh_tag_t [N_CAR-1:0][N_SEQ-1:0]        tag_r;
  logic [N_CAR-1:0][N_SEQ-1:0][RB_W-1:0] n_rb_r;
  logic [N_CAR-1:0][SEQ_W-1:0]           next_seq_r;
  logic [N_CAR-1:0]                      newest_valid_r;
  fh_tag_t [N_CAR-1:0]                   newest_tag_r;
  fh_tag_t                               sym_tag;

  assign discard = i_flush || flush_r;
  assign o_sym_ready = i_rst_n && (discard || !open_r[i_sym.car][i_sym.seq]);
  assign take = i_sym_valid && o_sym_ready;

  always_comb begin
    arrive = '0;
    arrive[i_sym.car][i_sym.seq] = take && !discard;
  end

  assign sym_tag = '{
          frame_id: i_sym.sfn[FRAME_ID_W-1:0],
          subframe: i_sym.subframe,
          symbol: SYMBOL_ID_W'(i_sym.symbol)
      };

  // SEAL
  // The time is registered, moved ahead by the lead and compared in three
  // stages, so the lead carries three more cycles and sealed_r rises in the
  // cycle where i_out_time is t_start - SEAL_LEAD_CYC.
  localparam int unsigned SEAL_PIPE = 3;

  cyc_t now_r;
  cyc_t ahead_r;

  always_ff @(posedge i_clk) begin
    now_r   <= i_out_time;
    ahead_r <= now_r + cyc_t'(SEAL_LEAD_CYC + SEAL_PIPE);
  end

  // TABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r        <= 1'b0;
      open_r         <= '0;
      sealed_r       <= '0;
      next_seq_r     <= '0;
      newest_valid_r <= '0;
    end else begin
      flush_r <= i_flush;
      for (int c = 0; c < N_CAR; c++) begin
        for (int q = 0; q < N_SEQ; q++) begin
          if (open_r[c][q] && !time_before(ahead_r, t_start_r[c][q])) begin
            sealed_r[c][q] <= 1'b1;
          end
          if (i_close[c][q]) begin
            open_r[c][q]   <= 1'b0;
            sealed_r[c][q] <= 1'b0;
          end
          if (arrive[c][q]) begin
            open_r[c][q]   <= 1'b1;
            sealed_r[c][q] <= 1'b0;
          end
        end
      end
      if (take && !discard) begin
        next_seq_r[i_sym.car]     <= i_sym.seq + 1'b1;
        newest_valid_r[i_sym.car] <= 1'b1;
      end
      if (i_flush) begin
        open_r         <= '0;
        sealed_r       <= '0;
        next_seq_r     <= '0;
        newest_valid_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CAR; c++) begin
      for (int q = 0; q < N_SEQ; q++) begin
        if (arrive[c][q]) begin
          t_start_r[c][q] <= i_sym.t_start;
          tag_r[c][q]     <= sym_tag;
          n_rb_r[c][q]    <= i_sym.n_rb;
        end
      end
    end
    if (take && !discard) begin
      newest_tag_r[i_sym.car] <= sym_tag;
    end
  end

  // DESCRIPTOR ANSWERS
  logic      res_valid_r;
  desc_res_t res_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      res_r <= '{car: i_sym.car, seq: i_sym.seq, ok: 1'b1, first_rb: '0, rb_cnt: i_sym.n_rb};
    end
  end

  assign o_desc_res_valid = res_valid_r;
  assign o_desc_res       = res_r;
  assign o_open           = open_r;
  assign o_arrive         = arrive;
  assign o_sealed         = sealed_r;
  assign o_tag            = tag_r;
  assign o_n_rb           = n_rb_r;
  assign o_next_seq       = next_seq_r;
  assign o_newest_valid   = newest_valid_r;
  assign o_newest_tag     = newest_tag_r;
  assign o_flushing       = discard;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_sym_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_sym_valid && !o_sym_ready) |=> i_sym_valid && $stable(
      i_sym
  ))
  else $error("tba_fh_sym_tab: symbol request changed before it was taken");

  a_close_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_close & ~open_r) == '0)
  else $error("tba_fh_sym_tab: close of an entry that is not open");

  a_sealed_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sealed_r & ~open_r) == '0)
  else $error("tba_fh_sym_tab: sealed flag on a free entry");
`endif
`endif

endmodule
