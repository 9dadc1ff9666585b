// Receive page pool: the shared pool built at the receive block's page count and port count.
module tba_rx_pool
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // write ports
    input  logic    [RX_POOL_PORTS-1:0]                i_wr_en,
    input  logic    [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] i_wr_page,
    input  logic    [RX_POOL_PORTS-1:0][          7:0] i_wr_addr,
    input  cplx16_t [RX_POOL_PORTS-1:0]                i_wr_data,
    // read ports, data POOL_RD_LAT cycles after the request
    input  logic    [RX_POOL_PORTS-1:0]                i_rd_en,
    input  logic    [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] i_rd_page,
    input  logic    [RX_POOL_PORTS-1:0][          7:0] i_rd_addr,
    output logic    [RX_POOL_PORTS-1:0]                o_rd_valid,
    output cplx16_t [RX_POOL_PORTS-1:0]                o_rd_data
);

  tba_pool #(
      .N_PAGES(RX_N_PAGE),
      .N_PORTS(RX_POOL_PORTS)
  ) u_pool (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_en   (i_wr_en),
      .i_wr_page (i_wr_page),
      .i_wr_addr (i_wr_addr),
      .i_wr_data (i_wr_data),
      .i_rd_en   (i_rd_en),
      .i_rd_page (i_rd_page),
      .i_rd_addr (i_rd_addr),
      .o_rd_valid(o_rd_valid),
      .o_rd_data (o_rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The receive page id is handed to the shared pool without a cast
  initial begin
    assert (RX_PAGE_W == PAGE_W)
    else
      $fatal(1, "tba_rx_pool: receive page id of %0d bits, pool page id of %0d", RX_PAGE_W, PAGE_W);
  end
`endif

endmodule
