// Window arithmetic of tba_cpw: overlap-add of the CP with the previous suffix, then the ramp-down gain.
module tba_cpw_window
  import tba_pkg::*;
(
    input  logic           i_clk,
    input  cplx16_t        i_sample,     // CP or body sample
    input  cplx16_t        i_suffix,     // previous symbol's body sample, zero without overlap
    input  logic    [16:0] i_gain_cur,   // u1.15, 1.0 outside the window
    input  logic    [16:0] i_gain_sfx,   // u1.15, zero without overlap
    input  logic    [16:0] i_gain_ramp,  // u1.15, delayed to the second multiply
    output cplx16_t        o_sample,     // seven cycles after the inputs
    output logic           o_sat
);

  localparam int unsigned X_W = 16;
  localparam int unsigned G_W = 17;
  localparam int unsigned P_W = X_W + G_W;
  localparam int unsigned S_W = P_W + 1;
  localparam int unsigned FRAC = 15;

  // Round half up to s2.13, then saturate by a check of the bits above the sign
  function automatic logic [X_W:0] round_sat(logic signed [S_W-1:0] value);
    logic signed [S_W-1:0] rounded;
    logic                  sat;
    rounded = (value + (S_W'(1) <<< (FRAC - 1))) >>> FRAC;
    sat = (rounded[S_W-1:X_W-1] != '0) && (rounded[S_W-1:X_W-1] != '1);
    return {sat, sat ? {rounded[S_W-1], {(X_W - 1) {!rounded[S_W-1]}}} : rounded[X_W-1:0]};
  endfunction

  // OVERLAP PRODUCTS
  logic signed [P_W-1:0] cur_i;
  logic signed [P_W-1:0] cur_q;
  logic signed [P_W-1:0] sfx_i;
  logic signed [P_W-1:0] sfx_q;

  tba_cpw_mul #(
      .A_W(X_W),
      .B_W(G_W)
  ) u_cur_i (
      .i_clk (i_clk),
      .i_a   (i_sample.i),
      .i_b   ($signed(i_gain_cur)),
      .o_prod(cur_i)
  );

  tba_cpw_mul #(
      .A_W(X_W),
      .B_W(G_W)
  ) u_cur_q (
      .i_clk (i_clk),
      .i_a   (i_sample.q),
      .i_b   ($signed(i_gain_cur)),
      .o_prod(cur_q)
  );

  tba_cpw_mul #(
      .A_W(X_W),
      .B_W(G_W)
  ) u_sfx_i (
      .i_clk (i_clk),
      .i_a   (i_suffix.i),
      .i_b   ($signed(i_gain_sfx)),
      .o_prod(sfx_i)
  );

  tba_cpw_mul #(
      .A_W(X_W),
      .B_W(G_W)
  ) u_sfx_q (
      .i_clk (i_clk),
      .i_a   (i_suffix.q),
      .i_b   ($signed(i_gain_sfx)),
      .o_prod(sfx_q)
  );

  // RAMP GAIN DELAY
  logic [2:0][G_W-1:0] ramp_r;

  always_ff @(posedge i_clk) begin
    ramp_r <= {ramp_r[1:0], i_gain_ramp};
  end

  // OVERLAP SUM
  logic signed [S_W-1:0] sum_i_r;
  logic signed [S_W-1:0] sum_q_r;
  cplx16_t               overlap_r;
  logic                  overlap_sat_r;
  logic        [G_W-1:0] ramp_gain_r;

  always_ff @(posedge i_clk) begin
    sum_i_r <= S_W'(cur_i) + S_W'(sfx_i);
    sum_q_r <= S_W'(cur_q) + S_W'(sfx_q);
  end

  logic [X_W:0] overlap_i;
  logic [X_W:0] overlap_q;

  assign overlap_i = round_sat(sum_i_r);
  assign overlap_q = round_sat(sum_q_r);

  always_ff @(posedge i_clk) begin
    overlap_r.i   <= overlap_i[X_W-1:0];
    overlap_r.q   <= overlap_q[X_W-1:0];
    overlap_sat_r <= overlap_i[X_W] || overlap_q[X_W];
    ramp_gain_r   <= ramp_r[2];
  end

  // RAMP PRODUCTS
  logic signed [P_W-1:0] ramp_i;
  logic signed [P_W-1:0] ramp_q;

  tba_cpw_mul #(
      .A_W(X_W),
      .B_W(G_W)
  ) u_ramp_i (
      .i_clk (i_clk),
      .i_a   (overlap_r.i),
      .i_b   ($signed(ramp_gain_r)),
      .o_prod(ramp_i)
  );

  tba_cpw_mul #(
      .A_W(X_W),
      .B_W(G_W)
  ) u_ramp_q (
      .i_clk (i_clk),
      .i_a   (overlap_r.q),
      .i_b   ($signed(ramp_gain_r)),
      .o_prod(ramp_q)
  );

  logic [1:0] overlap_sat_d_r;

  always_ff @(posedge i_clk) begin
    overlap_sat_d_r <= {overlap_sat_d_r[0], overlap_sat_r};
  end

  // FINAL ROUNDING
  cplx16_t sample_r;
  logic    sat_r;

  logic [X_W:0] final_i;
  logic [X_W:0] final_q;

  assign final_i = round_sat(S_W'(ramp_i));
  assign final_q = round_sat(S_W'(ramp_q));

  always_ff @(posedge i_clk) begin
    sample_r.i <= final_i[X_W-1:0];
    sample_r.q <= final_q[X_W-1:0];
    sat_r      <= final_i[X_W] || final_q[X_W] || overlap_sat_d_r[1];
  end

  assign o_sample = sample_r;
  assign o_sat    = sat_r;

endmodule
