// Time-domain page pool: one 256 x 32 macro per page, written by the IFFT and read by tba_cpw.
module tba_pool
  import tba_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // IFFT write port
    input  logic                   i_wr_en,
    input  logic [PAGE_W-1:0]      i_wr_page,
    input  logic [7:0]             i_wr_addr,
    input  cplx16_t                i_wr_data,
    // tba_cpw read port, data POOL_RD_LAT cycles after the request
    input  logic                   i_rd_en,
    input  logic [PAGE_W-1:0]      i_rd_page,
    input  logic [7:0]             i_rd_addr,
    output logic                   o_rd_valid,
    output cplx16_t                o_rd_data
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned N_GROUP = (N_PAGE + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_SEL_W = $clog2(N_GROUP);

  // REQUEST REGISTERS
  logic                wr_en_r;
  logic [PAGE_W-1:0]   wr_page_r;
  logic [7:0]          wr_addr_r;
  cplx16_t             wr_data_r;
  logic                rd_en_r;
  logic [PAGE_W-1:0]   rd_page_r;
  logic [7:0]          rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
      rd_en_r <= 1'b0;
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
  logic [N_PAGE-1:0][31:0] page_rdata;

  for (genvar page = 0; page < N_PAGE; page++) begin : g_page
    logic page_we;
    logic page_re;
    logic page_ce;
    logic [7:0] page_addr;

    assign page_we = wr_en_r && (wr_page_r == PAGE_W'(page));
    assign page_re = rd_en_r && (rd_page_r == PAGE_W'(page));
    assign page_ce = page_we || page_re;
    assign page_addr = page_we ? wr_addr_r : rd_addr_r;

    tba_ram_sp #(
        .DEPTH(PAGE_WORDS),
        .WIDTH(32)
    ) u_page (
        .i_clk  (i_clk),
        .i_en   (page_ce),
        .i_we   (page_we),
        .i_addr (page_addr),
        .i_wdata(wr_data_r),
        .o_rdata(page_rdata[page])
    );
  end

  // READ MUX, split over two stages
  logic                          rd_valid_macro_r;
  logic [PAGE_W-1:0]             rd_page_macro_r;
  logic [(1<<GROUP_SEL_W)-1:0][31:0] group_data_r;
  logic [GROUP_SEL_W-1:0]        group_sel_r;
  logic                          group_valid_r;
  cplx16_t                       rd_data_r;
  logic                          rd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_macro_r <= 1'b0;
      group_valid_r    <= 1'b0;
      rd_valid_r       <= 1'b0;
    end else begin
      rd_valid_macro_r <= rd_en_r;
      group_valid_r    <= rd_valid_macro_r;
      rd_valid_r       <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_page_macro_r <= rd_page_r;
    group_sel_r     <= rd_page_macro_r[PAGE_W-1:3];
    group_data_r <= '0;
    for (int group = 0; group < N_GROUP; group++) begin
      group_data_r[group] <= page_rdata[group*GROUP+32'(rd_page_macro_r[2:0])];
    end
    rd_data_r <= group_data_r[group_sel_r];
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data  = rd_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_en && i_rd_en) |-> (i_wr_page != i_rd_page))
  else $error("tba_pool: write and read of page %0d in one cycle", i_wr_page);

  a_wr_page_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en |-> (32'(i_wr_page) < N_PAGE));

  a_rd_page_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> (32'(i_rd_page) < N_PAGE));
`endif

endmodule
