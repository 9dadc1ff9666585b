// First half-band x2 interpolator, time-shared by the eight streams at 30.72 Msps each.
module tba_duc_hb1
  import tba_pkg::*;
#(
    parameter int unsigned U_W = 20,  // 61.44 Msps sample, s3.16
    parameter int unsigned FRAC_EXTRA = 3  // fraction bits beyond the input's
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  bb_beat_t                   i_beat,
    output logic                       o_valid,
    output logic        [STREAM_W-1:0] o_stream,
    output logic                       o_gate,
    output logic                       o_sof,
    output logic signed [     U_W-1:0] o_even_i,
    output logic signed [     U_W-1:0] o_even_q,
    output logic signed [     U_W-1:0] o_odd_i,
    output logic signed [     U_W-1:0] o_odd_q
);

  localparam int unsigned PAIRS = 6;
  localparam int unsigned X_W = 16;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned SUM_W = X_W + 1 + COEF_W + 1;
  localparam int unsigned SHIFT = 17 - FRAC_EXTRA;
  localparam int unsigned PIPE = 5;

  // Odd-phase coefficients over 2^17, index 0 is the innermost pair
  localparam logic [PAIRS-1:0][COEF_W-1:0] COEF = {
    -18'sd181, 18'sd1002, -18'sd3386, 18'sd9016, -18'sd22407, 18'sd81486
  };

  typedef struct packed {
    logic    gate;
    logic    sof;
    cplx16_t iq;
  } tap_t;

  // FILTER
  tap_t                    newest;
  tap_t                    centre;
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;
  logic signed [  U_W-1:0] odd_i_r;
  logic signed [  U_W-1:0] odd_q_r;

  assign newest = '{gate: i_beat.gate, sof: i_beat.sof, iq: i_beat.iq};

  tba_duc_hb #(
      .DATA_W(X_W),
      .SIDE_W(2),
      .DEPTH (N_STREAM),
      .PAIRS (PAIRS),
      .COEF_W(COEF_W),
      .COEF  (COEF),
      .SUM_W (SUM_W),
      .SHIFT (SHIFT)
  ) u_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_shift (i_beat.valid),
      .i_sample(newest),
      .o_centre(centre),
      .o_sum_i (sum_i),
      .o_sum_q (sum_q)
  );

  always_ff @(posedge i_clk) begin
    odd_i_r <= U_W'(sum_i >>> SHIFT);
    odd_q_r <= U_W'(sum_q >>> SHIFT);
  end

  // CENTRE TAP AND TAGS
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    tap_t                centre;
  } tag_t;

  tag_t [PIPE:0] tag_r;
  logic [PIPE:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[PIPE-1:0] & {PIPE{!i_clear}}, i_beat.valid && !i_clear};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[PIPE-1:0], STREAM_W'(i_beat.stream), centre};
  end

  assign o_valid  = live_r[PIPE];
  assign o_stream = tag_r[PIPE].stream;
  assign o_gate   = tag_r[PIPE].centre.gate;
  assign o_sof    = tag_r[PIPE].centre.sof;
  assign o_even_i = U_W'(tag_r[PIPE].centre.iq.i) <<< FRAC_EXTRA;
  assign o_even_q = U_W'(tag_r[PIPE].centre.iq.q) <<< FRAC_EXTRA;
  assign o_odd_i  = odd_i_r;
  assign o_odd_q  = odd_q_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The coefficient magnitudes sum to 1.79 per pair input, so the odd
  // output never needs saturation at U_W bits.
  function automatic logic fits(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] shifted;
    shifted = value >>> SHIFT;
    return shifted == SUM_W'(U_W'(shifted));
  endfunction

  a_odd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[PIPE-1] |-> (fits(
      sum_i
  ) && fits(
      sum_q
  )))
  else
    $error(
        "tba_duc_hb1: odd output %0d %0d beyond %0d bits", sum_i >>> SHIFT, sum_q >>> SHIFT, U_W
    );

  a_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat.valid |=> !i_beat.valid)
  else $error("tba_duc_hb1: input beats closer than two cycles");
`endif

endmodule
