// Two-stage multiply of a signed sample by a signed constant, split into two partial products.
module tba_duc_mul #(
    parameter int unsigned DATA_W = 17,
    parameter int unsigned COEF_W = 18,
    parameter logic [COEF_W-1:0] COEF = '0
) (
    input  logic                            i_clk,
    input  logic signed [       DATA_W-1:0] i_data,
    output logic signed [DATA_W+COEF_W-1:0] o_prod
);

  localparam int unsigned LO_W = COEF_W / 2;
  localparam int unsigned HI_W = COEF_W - LO_W;
  localparam int unsigned PROD_W = DATA_W + COEF_W;

  localparam logic [LO_W-1:0] COEF_LO = COEF[LO_W-1:0];
  localparam logic signed [HI_W-1:0] COEF_HI = COEF[COEF_W-1:LO_W];

  // PARTIAL PRODUCTS
  logic signed [  DATA_W+LO_W:0] lo_r;
  logic signed [DATA_W+HI_W-1:0] hi_r;
  logic signed [     PROD_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    lo_r <= i_data * $signed({1'b0, COEF_LO});
    hi_r <= i_data * COEF_HI;
  end

  // RECOMBINE
  always_ff @(posedge i_clk) begin
    prod_r <= (PROD_W'(hi_r) <<< LO_W) + PROD_W'(lo_r);
  end

  assign o_prod = prod_r;

endmodule
