// Two-clock register-file wrapper: writes on i_wr_clk, an asynchronous read of the addressed word.
module tba_ram_2c #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 76
) (
    input  logic                     i_wr_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  // The reader samples a word in its own clock domain only after the
  // writer's pointer has crossed, so the read path carries a maximum delay
  // instead of a clock relation.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_wr_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  assign o_rd_data = mem_r[i_rd_addr];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << $clog2(DEPTH)))
    else $fatal(1, "tba_ram_2c: depth %0d is not a power of two", DEPTH);
    assert (DEPTH * WIDTH <= 4096)
    else $fatal(1, "tba_ram_2c: %0d x %0d is over the flop limit", DEPTH, WIDTH);
  end
`endif

endmodule
