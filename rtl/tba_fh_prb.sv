// PRB writer of the fronthaul ingress: a claim for each PRB, then its three grid beats.
module tba_fh_prb
  import tba_pkg::*;
  import tba_fh_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_prb_valid,
    input  fh_prb_t    i_prb,
    output logic       o_prb_ready,
    input  logic       i_flush,
    output logic       o_claim_valid,
    output fh_claim_t  o_claim,
    input  logic       i_claim_ready,
    input  logic       i_claim_write,
    output logic       o_wr_pend,
    output logic       o_grid_wvalid,
    output grid_beat_t o_grid_wbeat,
    input  logic       i_grid_wready,
    output logic       o_busy
);

  localparam int unsigned VAL_W = 16;
  localparam int unsigned RE_PER_BEAT = AXI_DATA_W / (2 * VAL_W);
  localparam int unsigned N_VAL = 2 * SC_PER_RB;  // I and Q of every RE
  localparam logic [1:0] LAST_BEAT = 2'(BEATS_PER_RB - 1);

  typedef logic [BEATS_PER_RB-1:0][AXI_DATA_W-1:0] rb_lanes_t;

  // Mantissa j (I0, Q0, I1, ...) of a BFP PRB, most significant bit first
  // from bit 7 of byte 0
  function automatic logic [MANT_W-1:0] bfp_mant(logic [8*PRB_DATA_BYTES-1:0] data, int j);
    logic [MANT_W-1:0] mant;
    for (int b = 0; b < MANT_W; b++) begin
      int n;
      n = MANT_W * j + b;
      mant[MANT_W-1-b] = data[8*(n/8)+7-(n%8)];
    end
    return mant;
  endfunction

  // REs 0 to 11 as s2.13 I and Q, RE r in bits [32r+31:32r] with I low
  function automatic rb_lanes_t expand(logic [8*PRB_DATA_BYTES-1:0] data, logic bfp,
                                       logic [2:0] exponent);
    logic [N_VAL-1:0][VAL_W-1:0] vals;
    for (int j = 0; j < N_VAL; j++) begin
      if (bfp) begin
        vals[j] = VAL_W'(signed'(bfp_mant(data, j))) << exponent;
      end else begin
        vals[j] = {data[8*(2*j)+:8], data[8*(2*j+1)+:8]};
      end
    end
    return rb_lanes_t'(vals);
  endfunction

  // CLAIM STAGE
  // The PRB waits here for its claim answer. A granted PRB moves on when the
  // write stage is free, so the next claim overlaps the current PRB's beats.
  logic                     cr_valid_r;
  logic                     cr_granted_r;  // granted, waiting for the write stage
  fh_prb_t                  cr_item_r;
  logic                     cr_load;
  logic                     cr_answer;
  logic                     cr_grant;
  logic                     cr_move;

  // WRITE STAGE
  logic                     wr_valid_r;
  logic      [         1:0] wr_beat_r;
  logic      [STREAM_W-1:0] wr_slot_r;
  logic      [    RB_W-1:0] wr_rb_r;
  rb_lanes_t                wr_lanes_r;
  logic                     wr_beat_taken;
  logic                     wr_free;

  assign wr_beat_taken = wr_valid_r && i_grid_wready;
  assign wr_free = !wr_valid_r || (wr_beat_taken && (wr_beat_r == LAST_BEAT));

  // An END is claimed while the beats of its last PRB are still written, and
  // tba_fh_sym holds the grid done of a completing commit until the pending
  // flag drops, so the END does not have to wait here.
  assign o_wr_pend = wr_valid_r || cr_granted_r;
  assign o_claim_valid = cr_valid_r && !cr_granted_r;

  assign cr_answer = o_claim_valid && i_claim_ready;
  assign cr_grant = cr_answer && i_claim_write && (cr_item_r.kind == PRB_ITEM_PRB);
  assign cr_move = (cr_granted_r || cr_grant) && wr_free;
  // The stage takes the next PRB in the cycle of its answer when the PRB
  // leaves at once, so that claims answered two cycles after they show still
  // follow each other every three cycles.
  assign o_prb_ready = !cr_valid_r || ((cr_granted_r || cr_answer) && wr_free);
  assign cr_load = i_prb_valid && o_prb_ready && !i_flush;

  always_comb begin
    o_claim        = '0;
    o_claim.kind   = cr_item_r.kind;
    o_claim.stream = cr_item_r.stream;
    o_claim.rb     = cr_item_r.rb;
    o_claim.good   = cr_item_r.good;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cr_valid_r   <= 1'b0;
      cr_granted_r <= 1'b0;
    end else if (cr_load) begin
      cr_valid_r   <= 1'b1;
      cr_granted_r <= 1'b0;
    end else if (cr_move || (cr_answer && !cr_grant)) begin
      cr_valid_r   <= 1'b0;
      cr_granted_r <= 1'b0;
    end else if (cr_grant) begin
      cr_granted_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cr_load) begin
      cr_item_r <= i_prb;
    end
  end

  // WRITE STAGE: three beats of four REs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_valid_r <= 1'b0;
      wr_beat_r  <= 2'd0;
    end else if (cr_move) begin
      wr_valid_r <= 1'b1;
      wr_beat_r  <= 2'd0;
    end else if (wr_beat_taken) begin
      wr_valid_r <= (wr_beat_r != LAST_BEAT);
      wr_beat_r  <= wr_beat_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cr_move) begin
      wr_slot_r  <= cr_item_r.stream;
      wr_rb_r    <= cr_item_r.rb;
      wr_lanes_r <= expand(cr_item_r.data, cr_item_r.bfp, cr_item_r.exponent[2:0]);
    end
  end

  always_comb begin
    o_grid_wbeat      = '0;
    o_grid_wbeat.slot = wr_slot_r;
    o_grid_wbeat.rb   = wr_rb_r;
    o_grid_wbeat.beat = wr_beat_r;
    case (wr_beat_r)
      2'd1:    o_grid_wbeat.data = wr_lanes_r[1];
      2'd2:    o_grid_wbeat.data = wr_lanes_r[2];
      default: o_grid_wbeat.data = wr_lanes_r[0];
    endcase
  end

  assign o_grid_wvalid = wr_valid_r;
  assign o_busy        = cr_valid_r || wr_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (RE_PER_BEAT * BEATS_PER_RB == SC_PER_RB)
    else $fatal(1, "tba_fh_prb: %0d REs per beat do not fill an RB", RE_PER_BEAT);
  end

  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_claim_valid && !i_claim_ready && !i_flush |=>
                   o_claim_valid && $stable(
      o_claim
  ))
  else $error("tba_fh_prb: claim changed or withdrawn before its answer");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_grid_wvalid && !i_grid_wready && !i_flush |=>
                   o_grid_wvalid && $stable(
      o_grid_wbeat
  ))
  else $error("tba_fh_prb: grid beat changed before it was taken");

  a_bfp_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_prb_valid && (i_prb.kind == PRB_ITEM_PRB) && i_prb.bfp |->
                   (i_prb.exponent <= 4'(BFP_EXP_MAX)))
  else $error("tba_fh_prb: BFP exponent %0d above %0d", i_prb.exponent, BFP_EXP_MAX);

  a_rb_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_prb_valid && (i_prb.kind == PRB_ITEM_PRB) |-> (i_prb.rb < RB_W'(MAX_RB)))
  else $error("tba_fh_prb: RB %0d out of range", i_prb.rb);

  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cr_grant && !cr_load |=> !o_claim_valid)
  else $error("tba_fh_prb: claim still shown after its grant");
`endif

endmodule
