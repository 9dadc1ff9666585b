// Page pool: one 256 x 32 single-port macro per page, shared by N_PORTS write and read ports.
module tba_pool
  import tba_pkg::*;
#(
    parameter int unsigned N_PAGES = N_PAGE,
    parameter int unsigned N_PORTS = 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // write ports
    input  logic    [N_PORTS-1:0]             i_wr_en,
    input  logic    [N_PORTS-1:0][PAGE_W-1:0] i_wr_page,
    input  logic    [N_PORTS-1:0][       7:0] i_wr_addr,
    input  cplx16_t [N_PORTS-1:0]             i_wr_data,
    // read ports, data POOL_RD_LAT cycles after the request
    input  logic    [N_PORTS-1:0]             i_rd_en,
    input  logic    [N_PORTS-1:0][PAGE_W-1:0] i_rd_page,
    input  logic    [N_PORTS-1:0][       7:0] i_rd_addr,
    output logic    [N_PORTS-1:0]             o_rd_valid,
    output cplx16_t [N_PORTS-1:0]             o_rd_data
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned N_GROUP = (N_PAGES + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_SEL_W = (N_GROUP > 1) ? $clog2(N_GROUP) : 1;
  localparam int unsigned N_ACCESS = 2 * N_PORTS;

  // REQUEST REGISTERS
  logic    [N_PORTS-1:0]             wr_en_r;
  logic    [N_PORTS-1:0][PAGE_W-1:0] wr_page_r;
  logic    [N_PORTS-1:0][       7:0] wr_addr_r;
  cplx16_t [N_PORTS-1:0]             wr_data_r;
  logic    [N_PORTS-1:0]             rd_en_r;
  logic    [N_PORTS-1:0][PAGE_W-1:0] rd_page_r;
  logic    [N_PORTS-1:0][       7:0] rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
      rd_en_r <= '0;
    end else begin
      wr_en_r <= i_wr_en;
      rd_en_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_page_r <= i_wr_page;
    wr_addr_r <= i_wr_addr;
    wr_data_r <= i_wr_data;
    rd_page_r <= i_rd_page;
    rd_addr_r <= i_rd_addr;
  end

  // PAGES
  // At most one port touches a page in a cycle, so each page takes the
  // address and data of the one port that hits it through an AND-OR select.
  logic [N_GROUP*GROUP-1:0][31:0] page_rdata;

  for (genvar page = 0; page < N_PAGES; page++) begin : g_page
    logic    [N_PORTS-1:0] wr_hit;
    logic    [N_PORTS-1:0] rd_hit;
    logic                  page_we;
    logic                  page_ce;
    logic    [        7:0] page_addr;
    cplx16_t               page_wdata;

    always_comb begin
      page_addr  = '0;
      page_wdata = '0;
      for (int port = 0; port < N_PORTS; port++) begin
        wr_hit[port] = wr_en_r[port] && (wr_page_r[port] == PAGE_W'(page));
        rd_hit[port] = rd_en_r[port] && (rd_page_r[port] == PAGE_W'(page));
        page_addr  = page_addr | (wr_hit[port] ? wr_addr_r[port] : 8'd0)
            | (rd_hit[port] ? rd_addr_r[port] : 8'd0);
        page_wdata = page_wdata | (wr_hit[port] ? wr_data_r[port] : '0);
      end
    end

    assign page_we = |wr_hit;
    assign page_ce = page_we || (|rd_hit);

    tba_ram_sp #(
        .DEPTH(PAGE_WORDS),
        .WIDTH(32)
    ) u_page (
        .i_clk  (i_clk),
        .i_en   (page_ce),
        .i_we   (page_we),
        .i_addr (page_addr),
        .i_wdata(page_wdata),
        .o_rdata(page_rdata[page])
    );
  end

  for (genvar pad = N_PAGES; pad < N_GROUP * GROUP; pad++) begin : g_pad
    assign page_rdata[pad] = '0;
  end

  // READ MUX, split over two stages per port
  logic    [N_PORTS-1:0]                             rd_valid_macro_r;
  logic    [N_PORTS-1:0][          PAGE_W-1:0]       rd_page_macro_r;
  logic    [N_PORTS-1:0][(1<<GROUP_SEL_W)-1:0][31:0] group_data_r;
  logic    [N_PORTS-1:0][     GROUP_SEL_W-1:0]       group_sel_r;
  logic    [N_PORTS-1:0]                             group_valid_r;
  cplx16_t [N_PORTS-1:0]                             rd_data_r;
  logic    [N_PORTS-1:0]                             rd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_macro_r <= '0;
      group_valid_r    <= '0;
      rd_valid_r       <= '0;
    end else begin
      rd_valid_macro_r <= rd_en_r;
      group_valid_r    <= rd_valid_macro_r;
      rd_valid_r       <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_page_macro_r <= rd_page_r;
    group_data_r    <= '0;
    for (int port = 0; port < N_PORTS; port++) begin
      group_sel_r[port] <= GROUP_SEL_W'(rd_page_macro_r[port] >> 3);
      for (int group = 0; group < N_GROUP; group++) begin
        group_data_r[port][group] <= page_rdata[group*GROUP+32'(rd_page_macro_r[port][2:0])];
      end
      rd_data_r[port] <= group_data_r[port][group_sel_r[port]];
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data  = rd_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Accesses 0 to N_PORTS-1 are the writes, N_PORTS to 2 N_PORTS-1 the reads
  logic [N_ACCESS-1:0]             access_en;
  logic [N_ACCESS-1:0][PAGE_W-1:0] access_page;
  logic                            collision;
  logic [  PAGE_W-1:0]             collision_page;

  always_comb begin
    access_en      = {i_rd_en, i_wr_en};
    access_page    = {i_rd_page, i_wr_page};
    collision      = 1'b0;
    collision_page = '0;
    for (int first = 0; first < N_ACCESS; first++) begin
      for (int second = first + 1; second < N_ACCESS; second++) begin
        if (access_en[first] && access_en[second] && (access_page[first] == access_page[second])) begin
          collision      = 1'b1;
          collision_page = access_page[first];
        end
      end
    end
  end

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !collision)
  else $error("tba_pool: two accesses to page %0d in one cycle", $sampled(collision_page));

  for (genvar port = 0; port < N_PORTS; port++) begin : g_port_check
    a_wr_page_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en[port] |-> (32'(i_wr_page[port]) < N_PAGES))
    else
      $error(
          "tba_pool: write port %0d to page %0d beyond the pool", port, $sampled(i_wr_page[port])
      );

    a_rd_page_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en[port] |-> (32'(i_rd_page[port]) < N_PAGES))
    else
      $error(
          "tba_pool: read port %0d of page %0d beyond the pool", port, $sampled(i_rd_page[port])
      );
  end

  initial begin
    assert (N_PAGES <= (1 << PAGE_W))
    else $fatal(1, "tba_pool: %0d pages do not fit a %0d-bit page id", N_PAGES, PAGE_W);
  end
`endif

endmodule
