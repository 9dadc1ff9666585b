// Synchronizer wrapper: a chain of flops that brings a level into the clock domain of i_clk.
module tba_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  // Each bit crosses on its own. A bus must change in one bit at a time
  // (gray code) or be held stable until it is read.
  logic [STAGES-1:0][WIDTH-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= {STAGES{RESET_VALUE}};
    end else begin
      chain_r <= {chain_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = chain_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "tba_sync: %0d stages, at least 2 are needed", STAGES);
  end
`endif

endmodule
