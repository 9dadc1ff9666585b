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
  localparam int unsigned HIST = 2 * PAIRS - 1;  // past samples per stream
  localparam int unsigned CHAIN = N_STREAM * HIST;
  localparam int unsigned X_W = 16;
  localparam int unsigned PRE_W = X_W + 1;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned PROD_W = PRE_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + 1;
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

  // INPUT HISTORY
  // One shift per input beat. Streams arrive in strict rotation, so the
  // current stream's sample from m inputs back sits at chain[8m - 1].
  tap_t [CHAIN-1:0] chain_r;
  tap_t             newest;
  tap_t [   HIST:0] taps;  // taps[m] = x[q - m]

  assign newest = '{gate: i_beat.gate, sof: i_beat.sof, iq: i_beat.iq};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else if (i_clear) begin
      chain_r <= '0;
    end else if (i_beat.valid) begin
      chain_r <= {chain_r[CHAIN-2:0], newest};
    end
  end

  always_comb begin
    taps[0] = newest;
    for (int m = 1; m <= HIST; m++) begin
      taps[m] = chain_r[N_STREAM*m-1];
    end
  end

  // PRE-ADDERS
  // Pair p (0 = innermost) adds x[q - 5 + p] and x[q - 6 - p].
  logic signed [PRE_W-1:0] pre_i_r[PAIRS];
  logic signed [PRE_W-1:0] pre_q_r[PAIRS];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      pre_i_r[p] <= PRE_W'(taps[PAIRS-1-p].iq.i) + PRE_W'(taps[PAIRS+p].iq.i);
      pre_q_r[p] <= PRE_W'(taps[PAIRS-1-p].iq.q) + PRE_W'(taps[PAIRS+p].iq.q);
    end
  end

  // MULTIPLIERS
  logic signed [PROD_W-1:0] prod_i[PAIRS];
  logic signed [PROD_W-1:0] prod_q[PAIRS];

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    tba_duc_mul #(
        .DATA_W(PRE_W),
        .COEF_W(COEF_W),
        .COEF  (COEF[p])
    ) u_mul_i (
        .i_clk (i_clk),
        .i_data(pre_i_r[p]),
        .o_prod(prod_i[p])
    );

    tba_duc_mul #(
        .DATA_W(PRE_W),
        .COEF_W(COEF_W),
        .COEF  (COEF[p])
    ) u_mul_q (
        .i_clk (i_clk),
        .i_data(pre_q_r[p]),
        .o_prod(prod_q[p])
    );
  end

  // ADDER TREE, one level per stage, rounding constant in the second level
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (SHIFT - 1);

  logic signed [SUM_W-1:0] level1_i_r[3];
  logic signed [SUM_W-1:0] level1_q_r[3];
  logic signed [SUM_W-1:0] level2_i_r[2];
  logic signed [SUM_W-1:0] level2_q_r[2];
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;
  logic signed [  U_W-1:0] odd_i_r;
  logic signed [  U_W-1:0] odd_q_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 3; t++) begin
      level1_i_r[t] <= SUM_W'(prod_i[2*t]) + SUM_W'(prod_i[2*t+1]);
      level1_q_r[t] <= SUM_W'(prod_q[2*t]) + SUM_W'(prod_q[2*t+1]);
    end
    level2_i_r[0] <= level1_i_r[0] + level1_i_r[1];
    level2_q_r[0] <= level1_q_r[0] + level1_q_r[1];
    level2_i_r[1] <= level1_i_r[2] + HALF;
    level2_q_r[1] <= level1_q_r[2] + HALF;
    odd_i_r       <= U_W'(sum_i >>> SHIFT);
    odd_q_r       <= U_W'(sum_q >>> SHIFT);
  end

  assign sum_i = level2_i_r[0] + level2_i_r[1];
  assign sum_q = level2_q_r[0] + level2_q_r[1];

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
    tag_r <= {tag_r[PIPE-1:0], STREAM_W'(i_beat.stream), taps[PAIRS]};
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
