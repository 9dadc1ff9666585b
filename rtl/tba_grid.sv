// Compressed grid store: eight RB-word slots in one single-port RAM between the DMA and the IFFT.
module tba_grid
  import tba_pkg::*;
  import tba_grid_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_wvalid,
    input  grid_beat_t i_wbeat,
    output logic       o_wready,

    input  logic      i_job_start_valid,
    input  ifft_job_t i_job_start,
    output logic      o_job_start_ready,

    input logic [N_STREAM-1:0][MAX_RB-1:0] i_rb_written,

    output logic                     o_bin_valid,
    output cplx16_t                  o_bin,
    output logic                     o_bin_sop,
    output ifft_job_t                o_bin_job,
    output logic      [N_STREAM-1:0] o_slot_free,

    output logic o_busy
);

  logic                   word_valid;
  logic [SLOT_ADDR_W-1:0] word_addr;
  logic [GRID_WORD_W-1:0] word;
  logic                   word_ack;
  logic                   comp_busy;
  logic                   rd_en;
  logic [SLOT_ADDR_W-1:0] rd_addr;
  logic [GRID_WORD_W-1:0] ram_rdata;
  logic                   rd_busy;
  logic [   N_STREAM-1:0] wr_pend;

  // WRITE PATH
  tba_grid_comp u_comp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wvalid    (i_wvalid),
      .i_wbeat     (i_wbeat),
      .o_wready    (o_wready),
      .o_word_valid(word_valid),
      .o_word_addr (word_addr),
      .o_word      (word),
      .i_word_ack  (word_ack),
      .o_pend_slots(wr_pend),
      .o_busy      (comp_busy)
  );

  // READ PATH
  tba_grid_rd u_rd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_start_valid(i_job_start_valid),
      .i_job_start      (i_job_start),
      .o_job_start_ready(o_job_start_ready),
      .o_rd_en          (rd_en),
      .o_rd_addr        (rd_addr),
      .i_rd_data        (ram_rdata),
      .i_wr_pend        (wr_pend),
      .i_rb_written     (i_rb_written),
      .o_bin_valid      (o_bin_valid),
      .o_bin            (o_bin),
      .o_bin_sop        (o_bin_sop),
      .o_bin_job        (o_bin_job),
      .o_slot_free      (o_slot_free),
      .o_busy           (rd_busy)
  );

  // RAM PORT
  // Reads win the port so the bin stream never stalls; they come at most once every six
  // cycles, so a waiting word is written within one cycle.
  logic                   ram_en;
  logic                   ram_we;
  logic [SLOT_ADDR_W-1:0] ram_addr;

  assign word_ack = word_valid && !rd_en;
  assign ram_en   = rd_en || word_valid;
  assign ram_we   = !rd_en;
  assign ram_addr = rd_en ? rd_addr : word_addr;

  tba_ram_sp #(
      .DEPTH(GRID_DEPTH),
      .WIDTH(GRID_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(word),
      .o_rdata(ram_rdata)
  );

  assign o_busy = comp_busy || rd_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (word_valid && !word_ack) |=> word_valid && $stable(
      word_addr
  ))
  else $error("tba_grid: pending word dropped");

  // a read never overtakes a word of the same RB waiting to be written
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(rd_en && word_valid && (rd_addr == word_addr)))
  else $error("tba_grid: RB read before its word was written");

  a_no_read_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |=> !rd_en)
  else $error("tba_grid: reads in consecutive cycles");
`endif

endmodule
