// Touba-LPHY: LTE downlink low-PHY and digital front end for two carriers and four antennas.
module tba_top
  import tba_pkg::*;
  import tba_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite register slave
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [              2:0] i_axil_awprot,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [              2:0] i_axil_arprot,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,

    // AXI4 master to DDR
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [           1:0] i_axi_bresp,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,

    // Timing
    input logic i_frame_pulse,

    // DAC sample ports, I in [15:0] and Q in [31:16]
    output logic                   o_dac_valid,
    output logic [N_ANT-1:0][31:0] o_dac_iq,

    output logic o_irq
);

  // RINGS
  ring_cfg_t  [      N_CAR-1:0]                 ring_cfg;
  logic       [      N_CAR-1:0]                 ring_en;
  logic       [      N_CAR-1:0]                 ring_abort;
  logic       [      N_CAR-1:0]                 ring_stop;
  logic       [      N_CAR-1:0][RING_IDX_W-1:0] ring_tail;
  logic       [      N_CAR-1:0]                 ring_tail_wr;
  logic       [      N_CAR-1:0][RING_IDX_W-1:0] ring_head;
  logic       [      N_CAR-1:0][           1:0] ring_state;

  // CORE TO DMA
  cyc_t                                         out_time;
  logic                                         flush;
  logic       [DESC_LEAD_W-1:0]                 desc_lead;
  logic                                         dma_busy;
  evt_t                                         dma_evt;
  logic                                         sym_valid;
  logic                                         sym_ready;
  dma_sym_t                                     sym;
  logic                                         desc_res_valid;
  desc_res_t                                    desc_res;
  logic                                         grid_done_valid;
  job_id_t                                      grid_done;
  logic                                         grid_err_valid;
  job_id_t                                      grid_err;
  logic                                         job_zero_valid;
  job_zero_t                                    job_zero;
  logic                                         grid_wvalid;
  logic                                         grid_wready;
  grid_beat_t                                   grid_wbeat;
  logic       [   N_STREAM-1:0]                 slot_free;

  // SETTINGS THE DMA DOES NOT USE
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         locked;
  cfg_t                                         cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTER PAGE
  logic                                         page_wr_fire;
  addr_t                                        page_wr_addr;
  word_t                                        page_wr_data;
  strb_t                                        page_wr_strb;
  logic                                         page_wr_ok;
  addr_t                                        page_rd_addr;
  word_t                                        page_rd_data;
  logic                                         page_rd_hit;
  logic       [            1:0]                 page_irq;

  // DMA
  tba_dma u_dma (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_time       (out_time),
      .o_axi_arvalid    (o_axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .o_axi_arid       (o_axi_arid),
      .o_axi_arcache    (o_axi_arcache),
      .o_axi_arprot     (o_axi_arprot),
      .i_axi_rvalid     (i_axi_rvalid),
      .o_axi_rready     (o_axi_rready),
      .i_axi_rdata      (i_axi_rdata),
      .i_axi_rresp      (i_axi_rresp),
      .i_axi_rlast      (i_axi_rlast),
      .i_axi_rid        (i_axi_rid),
      .o_axi_awvalid    (o_axi_awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_awaddr     (o_axi_awaddr),
      .o_axi_awlen      (o_axi_awlen),
      .o_axi_awsize     (o_axi_awsize),
      .o_axi_awburst    (o_axi_awburst),
      .o_axi_awid       (o_axi_awid),
      .o_axi_awcache    (o_axi_awcache),
      .o_axi_awprot     (o_axi_awprot),
      .o_axi_wvalid     (o_axi_wvalid),
      .i_axi_wready     (i_axi_wready),
      .o_axi_wdata      (o_axi_wdata),
      .o_axi_wstrb      (o_axi_wstrb),
      .o_axi_wlast      (o_axi_wlast),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (o_axi_bready),
      .i_axi_bresp      (i_axi_bresp),
      .i_axi_bid        (i_axi_bid),
      .i_ring_cfg       (ring_cfg),
      .i_ring_en        (ring_en),
      .i_ring_abort     (ring_abort),
      .i_ring_tail      (ring_tail),
      .i_ring_tail_wr   (ring_tail_wr),
      .o_ring_head      (ring_head),
      .o_ring_state     (ring_state),
      .o_ring_stop      (ring_stop),
      .i_desc_lead      (desc_lead),
      .i_flush          (flush),
      .o_busy           (dma_busy),
      .i_sym_valid      (sym_valid),
      .i_sym            (sym),
      .o_sym_ready      (sym_ready),
      .o_desc_res_valid (desc_res_valid),
      .o_desc_res       (desc_res),
      .o_grid_done_valid(grid_done_valid),
      .o_grid_done      (grid_done),
      .o_grid_err_valid (grid_err_valid),
      .o_grid_err       (grid_err),
      .i_job_zero_valid (job_zero_valid),
      .i_job_zero       (job_zero),
      .o_grid_wvalid    (grid_wvalid),
      .o_grid_wbeat     (grid_wbeat),
      .i_grid_wready    (grid_wready),
      .i_slot_free      (slot_free),
      .o_evt            (dma_evt)
  );

  // RING REGISTERS
  tba_dma_regs u_dma_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_page_wr_fire(page_wr_fire),
      .i_page_wr_addr(page_wr_addr),
      .i_page_wr_data(page_wr_data),
      .i_page_wr_strb(page_wr_strb),
      .o_page_wr_ok  (page_wr_ok),
      .i_page_rd_addr(page_rd_addr),
      .o_page_rd_data(page_rd_data),
      .o_page_rd_hit (page_rd_hit),
      .o_page_irq    (page_irq),
      .o_ring_cfg    (ring_cfg),
      .o_ring_en     (ring_en),
      .o_ring_abort  (ring_abort),
      .o_ring_tail   (ring_tail),
      .o_ring_tail_wr(ring_tail_wr),
      .i_ring_head   (ring_head),
      .i_ring_state  (ring_state)
  );

  // CORE
  // Every RB of a DMA slot is written before its job starts.
  tba_dl_core u_core (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .i_frame_pulse    (i_frame_pulse),
      .o_dac_valid      (o_dac_valid),
      .o_dac_iq         (o_dac_iq),
      .o_irq            (o_irq),
      .o_out_time       (out_time),
      .o_flush          (flush),
      .o_locked         (locked),
      .o_cfg            (cfg),
      .o_desc_lead      (desc_lead),
      .o_sym_valid      (sym_valid),
      .o_sym            (sym),
      .i_sym_ready      (sym_ready),
      .i_desc_res_valid (desc_res_valid),
      .i_desc_res       (desc_res),
      .i_grid_done_valid(grid_done_valid),
      .i_grid_done      (grid_done),
      .i_grid_err_valid (grid_err_valid),
      .i_grid_err       (grid_err),
      .o_job_zero_valid (job_zero_valid),
      .o_job_zero       (job_zero),
      .i_grid_wvalid    (grid_wvalid),
      .i_grid_wbeat     (grid_wbeat),
      .o_grid_wready    (grid_wready),
      .o_slot_free      (slot_free),
      .i_rb_written     ('1),
      .i_abort          (ring_stop),
      .i_ingress_busy   (dma_busy),
      .i_ingress_evt    (dma_evt),
      .o_page_wr_fire   (page_wr_fire),
      .o_page_wr_addr   (page_wr_addr),
      .o_page_wr_data   (page_wr_data),
      .o_page_wr_strb   (page_wr_strb),
      .i_page_wr_ok     (page_wr_ok),
      .o_page_rd_addr   (page_rd_addr),
      .i_page_rd_data   (page_rd_data),
      .i_page_rd_hit    (page_rd_hit),
      .i_page_irq       (page_irq)
  );

endmodule
