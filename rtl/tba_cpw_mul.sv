// Two-stage signed multiply, split into two partial products on the second operand.
module tba_cpw_mul #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 17
) (
    input  logic                      i_clk,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_prod
);

  localparam int unsigned LO_W = B_W / 2;
  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned PROD_W = A_W + B_W;

  // PARTIAL PRODUCTS
  logic signed [  A_W+LO_W:0] lo_r;
  logic signed [A_W+HI_W-1:0] hi_r;
  logic signed [  PROD_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    lo_r <= i_a * $signed({1'b0, i_b[LO_W-1:0]});
    hi_r <= i_a * $signed(i_b[B_W-1:LO_W]);
  end

  // RECOMBINE
  always_ff @(posedge i_clk) begin
    prod_r <= (PROD_W'(hi_r) <<< LO_W) + PROD_W'(lo_r);
  end

  assign o_prod = prod_r;

endmodule
