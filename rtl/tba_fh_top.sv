// Touba-LPHY fronthaul build: the downlink block fed from a split 7.1 eCPRI stream.
module tba_fh_top
  import tba_pkg::*;
  import tba_regs_pkg::*;
  import tba_fh_pkg::*;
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

    // Fronthaul stream, AXI4-Stream without TREADY
    input logic                 i_fh_clk,
    input logic                 i_fh_rst_n,
    input logic                 i_fh_tvalid,
    input logic [FH_DATA_W-1:0] i_fh_tdata,
    input logic [FH_KEEP_W-1:0] i_fh_tkeep,
    input logic                 i_fh_tlast,
    input logic                 i_fh_tuser,

    // Timing
    input logic i_frame_pulse,

    // DAC sample ports, I in [15:0] and Q in [31:16]
    output logic                       o_dac_valid,
    output logic [N_ANT-1:0][    31:0] o_dac_iq,
    output logic                       o_irq
);

  // CORE INTERFACE
  cyc_t                                  out_time;
  logic                                  flush;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  locked;  // the intake runs whether or not the block is locked
  logic            [DESC_LEAD_W-1:0]     desc_lead;  // no descriptors in this build
  /* verilator lint_on UNUSEDSIGNAL */
  cfg_t                                  cfg;
  logic                                  sym_valid;
  dma_sym_t                              sym;
  logic                                  sym_ready;
  logic                                  desc_res_valid;
  desc_res_t                             desc_res;
  logic                                  grid_done_valid;
  job_id_t                               grid_done;
  logic                                  grid_err_valid;
  job_id_t                               grid_err;
  logic                                  job_zero_valid;
  job_zero_t                             job_zero;
  logic                                  grid_wvalid;
  grid_beat_t                            grid_wbeat;
  logic                                  grid_wready;
  logic            [   N_STREAM-1:0]     slot_free;
  logic            [   N_STREAM-1:0][MAX_RB-1:0] rb_written;
  logic                                  page_wr_fire;
  addr_t                                 page_wr_addr;
  word_t                                 page_wr_data;
  strb_t                                 page_wr_strb;
  logic                                  page_wr_ok;
  addr_t                                 page_rd_addr;
  word_t                                 page_rd_data;
  logic                                  page_rd_hit;
  logic            [              1:0]   page_irq;

  // INGRESS
  fh_cfg_t                               fh_cfg;
  logic            [   N_STREAM-1:0]     eaxc_wr;
  logic                                  running;
  logic                                  beat_valid;
  fh_beat_t                              beat;
  logic                                  beat_ready;
  logic                                  hdr_valid;
  fh_hdr_t                               hdr;
  logic                                  hdr_res_valid;
  fh_hdr_res_t                           hdr_res;
  logic                                  prb_valid;
  fh_prb_t                               prb;
  logic                                  prb_ready;
  logic                                  claim_valid;
  fh_claim_t                             claim;
  logic                                  claim_ready;
  logic                                  claim_write;
  logic                                  prb_pend;
  fh_evt_t         [              1:0]   fh_evt;
  logic                                  parse_busy;
  logic                                  prb_busy;
  logic                                  sym_busy;
  logic                                  ingress_busy;

  assign ingress_busy = parse_busy || prb_busy || sym_busy;

  // SHARED CORE
  tba_dl_core #(
      .INGRESS_ID(INGRESS_ID_FH)
  ) u_core (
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
      .i_rb_written     (rb_written),
      .i_abort          ('0),
      .i_ingress_busy   (ingress_busy),
      .i_ingress_evt    ('0),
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

  // FRONTHAUL PAGE
  tba_fh_regs #(
      .N_SOURCE(2)
  ) u_fh_regs (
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
      .o_fh_cfg      (fh_cfg),
      .o_eaxc_wr     (eaxc_wr),
      .i_running     (running),
      .i_evt         (fh_evt)
  );

  // STREAM CROSSING
  tba_fh_cdc u_cdc (
      .i_fh_clk  (i_fh_clk),
      .i_fh_rst_n(i_fh_rst_n),
      .i_tvalid  (i_fh_tvalid),
      .i_tdata   (i_fh_tdata),
      .i_tkeep   (i_fh_tkeep),
      .i_tlast   (i_fh_tlast),
      .i_tuser   (i_fh_tuser),
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_valid   (beat_valid),
      .o_beat    (beat),
      .i_ready   (beat_ready),
      .o_running (running)
  );

  // FRAME PARSER
  tba_fh_parse u_parse (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (beat_valid),
      .i_beat         (beat),
      .o_ready        (beat_ready),
      .i_fh_cfg       (fh_cfg),
      .i_eaxc_wr      (eaxc_wr),
      .i_flush        (flush),
      .o_hdr_valid    (hdr_valid),
      .o_hdr          (hdr),
      .i_hdr_res_valid(hdr_res_valid),
      .i_hdr_res      (hdr_res),
      .o_prb_valid    (prb_valid),
      .o_prb          (prb),
      .i_prb_ready    (prb_ready),
      .o_evt          (fh_evt[0]),
      .o_busy         (parse_busy)
  );

  // PRB EXPANSION
  tba_fh_prb u_prb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_prb_valid  (prb_valid),
      .i_prb        (prb),
      .o_prb_ready  (prb_ready),
      .i_flush      (flush),
      .o_claim_valid(claim_valid),
      .o_claim      (claim),
      .i_claim_ready(claim_ready),
      .i_claim_write(claim_write),
      .o_wr_pend    (prb_pend),
      .o_grid_wvalid(grid_wvalid),
      .o_grid_wbeat (grid_wbeat),
      .i_grid_wready(grid_wready),
      .o_busy       (prb_busy)
  );

  // SYMBOLS, SLOTS AND MASKS
  tba_fh_sym u_sym (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_time       (out_time),
      .i_flush          (flush),
      .i_cfg            (cfg),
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
      .i_slot_free      (slot_free),
      .o_rb_written     (rb_written),
      .i_hdr_valid      (hdr_valid),
      .i_hdr            (hdr),
      .o_hdr_res_valid  (hdr_res_valid),
      .o_hdr_res        (hdr_res),
      .i_claim_valid    (claim_valid),
      .i_claim          (claim),
      .o_claim_ready    (claim_ready),
      .o_claim_write    (claim_write),
      .i_prb_pend       (prb_pend),
      .o_evt            (fh_evt[1]),
      .o_busy           (sym_busy)
  );

endmodule
