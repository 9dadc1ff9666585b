// Touba-LPHY: LTE downlink low-PHY and digital front end for two carriers and four antennas.
module tba_top
  import tba_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,

    // AXI4-Lite register slave
    input  logic                       i_axil_awvalid,
    output logic                       o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0]     i_axil_awaddr,
    input  logic [2:0]                 i_axil_awprot,
    input  logic                       i_axil_wvalid,
    output logic                       o_axil_wready,
    input  logic [AXIL_DATA_W-1:0]     i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0]   i_axil_wstrb,
    output logic                       o_axil_bvalid,
    input  logic                       i_axil_bready,
    output logic [1:0]                 o_axil_bresp,
    input  logic                       i_axil_arvalid,
    output logic                       o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0]     i_axil_araddr,
    input  logic [2:0]                 i_axil_arprot,
    output logic                       o_axil_rvalid,
    input  logic                       i_axil_rready,
    output logic [AXIL_DATA_W-1:0]     o_axil_rdata,
    output logic [1:0]                 o_axil_rresp,

    // AXI4 master to DDR
    output logic                       o_axi_arvalid,
    input  logic                       i_axi_arready,
    output logic [AXI_ADDR_W-1:0]      o_axi_araddr,
    output logic [7:0]                 o_axi_arlen,
    output logic [2:0]                 o_axi_arsize,
    output logic [1:0]                 o_axi_arburst,
    output logic [AXI_ID_W-1:0]        o_axi_arid,
    output logic [3:0]                 o_axi_arcache,
    output logic [2:0]                 o_axi_arprot,
    input  logic                       i_axi_rvalid,
    output logic                       o_axi_rready,
    input  logic [AXI_DATA_W-1:0]      i_axi_rdata,
    input  logic [1:0]                 i_axi_rresp,
    input  logic                       i_axi_rlast,
    input  logic [AXI_ID_W-1:0]        i_axi_rid,
    output logic                       o_axi_awvalid,
    input  logic                       i_axi_awready,
    output logic [AXI_ADDR_W-1:0]      o_axi_awaddr,
    output logic [7:0]                 o_axi_awlen,
    output logic [2:0]                 o_axi_awsize,
    output logic [1:0]                 o_axi_awburst,
    output logic [AXI_ID_W-1:0]        o_axi_awid,
    output logic [3:0]                 o_axi_awcache,
    output logic [2:0]                 o_axi_awprot,
    output logic                       o_axi_wvalid,
    input  logic                       i_axi_wready,
    output logic [AXI_DATA_W-1:0]      o_axi_wdata,
    output logic [AXI_STRB_W-1:0]      o_axi_wstrb,
    output logic                       o_axi_wlast,
    input  logic                       i_axi_bvalid,
    output logic                       o_axi_bready,
    input  logic [1:0]                 i_axi_bresp,
    input  logic [AXI_ID_W-1:0]        i_axi_bid,

    // Timing
    input  logic                       i_frame_pulse,

    // DAC sample ports, I in [15:0] and Q in [31:16]
    output logic                       o_dac_valid,
    output logic [N_ANT-1:0][31:0]     o_dac_iq,

    output logic                       o_irq
);

  // CONFIGURATION AND COMMANDS
  cfg_t                                  cfg;
  tbl_wr_t                               tbl_wr;
  logic                                  commit;
  logic                                  commit_req;
  logic [ADVANCE_W-1:0]                  advance;
  logic [DESC_LEAD_W-1:0]                desc_lead;
  logic [9:0]                            sfn_init;
  logic                                  relock;
  ring_cfg_t [N_CAR-1:0]                 ring_cfg;
  logic [N_CAR-1:0]                      ring_en;
  logic [N_CAR-1:0]                      ring_abort;
  logic [N_CAR-1:0][RING_IDX_W-1:0]      ring_tail;
  logic [N_CAR-1:0]                      ring_tail_wr;
  logic [N_CAR-1:0][RING_IDX_W-1:0]      ring_head;
  logic [N_CAR-1:0][1:0]                 ring_state;
  evt_t [N_EVT_SRC-1:0]                  evt;
  meter_t [N_ANT-1:0]                    meter;
  logic [N_ANT-1:0]                      meter_clr_peak;
  logic [N_ANT-1:0]                      meter_clr_clip;

  // TIME BASE
  logic                                  locked;
  logic                                  lock;
  logic                                  flush;
  logic                                  flush_busy;
  logic                                  flushing;
  cyc_t                                  out_time;
  logic                                  out_sof;
  logic [13:0]                           frame_status;
  logic                                  rec_valid;
  sym_rec_t                              rec;

  // FRONT END
  logic                                  sym_valid;
  logic                                  sym_ready;
  dma_sym_t                              sym;
  logic                                  desc_res_valid;
  desc_res_t                             desc_res;
  logic                                  grid_done_valid;
  job_id_t                               grid_done;
  logic                                  grid_err_valid;
  job_id_t                               grid_err;
  logic                                  job_zero_valid;
  job_zero_t                             job_zero;
  logic                                  grid_wvalid;
  logic                                  grid_wready;
  grid_beat_t                            grid_wbeat;
  logic [N_STREAM-1:0]                   slot_free;
  logic                                  job_start_valid;
  logic                                  job_start_ready;
  ifft_job_t                             job_start;
  logic                                  bin_valid;
  cplx16_t                               bin;
  logic                                  bin_sop;
  ifft_job_t                             bin_job;
  logic                                  pool_we;
  logic [PAGE_W-1:0]                     pool_wr_page;
  logic [7:0]                            pool_wr_addr;
  cplx16_t                               pool_wr_data;
  logic                                  job_done_valid;
  job_id_t                               job_done;
  logic                                  play_valid;
  logic                                  play_ready;
  play_t                                 play;
  logic                                  page_free_valid;
  logic [PAGE_W-1:0]                     page_free;
  logic                                  pool_rd_en;
  logic [PAGE_W-1:0]                     pool_rd_page;
  logic [7:0]                            pool_rd_addr;
  logic                                  pool_rd_valid;
  cplx16_t                               pool_rd_data;
  logic                                  dma_busy;
  logic                                  sched_busy;
  logic                                  grid_busy;
  logic                                  fft_busy;
  logic                                  cpw_busy;

  // BACK END
  bb_beat_t                              cpw_beat;
  duc_beat_t                             duc_beat;
  ant_beat_t                             mix_beat;
  ant_beat_t                             cfr_beat;

  assign flush_busy = dma_busy || sched_busy || grid_busy || fft_busy || cpw_busy;

  // REGISTERS
  tba_regs u_regs (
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
      .o_cfg            (cfg),
      .o_tbl_wr         (tbl_wr),
      .i_commit         (commit),
      .o_commit_req     (commit_req),
      .o_advance        (advance),
      .o_desc_lead      (desc_lead),
      .o_sfn_init       (sfn_init),
      .o_relock         (relock),
      .o_ring_cfg       (ring_cfg),
      .o_ring_en        (ring_en),
      .o_ring_abort     (ring_abort),
      .o_ring_tail      (ring_tail),
      .o_ring_tail_wr   (ring_tail_wr),
      .i_ring_head      (ring_head),
      .i_ring_state     (ring_state),
      .i_locked         (locked),
      .i_flush_busy     (flushing),
      .i_out_time       (out_time),
      .i_frame_status   (frame_status),
      .i_evt            (evt),
      .i_meter          (meter),
      .o_meter_clr_peak (meter_clr_peak),
      .o_meter_clr_clip (meter_clr_clip),
      .o_irq            (o_irq)
  );

  // TIMER
  tba_timer u_timer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_pulse  (i_frame_pulse),
      .i_cfg          (cfg),
      .i_commit_req   (commit_req),
      .o_commit       (commit),
      .i_advance      (advance),
      .i_sfn_init     (sfn_init),
      .i_relock       (relock),
      .i_flush_busy   (flush_busy),
      .o_locked       (locked),
      .o_lock         (lock),
      .o_flush        (flush),
      .o_flushing     (flushing),
      .o_out_time     (out_time),
      .o_out_sof      (out_sof),
      .o_frame_status (frame_status),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_evt          (evt[EVT_SRC_TIMER])
  );

  // DMA
  tba_dma u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_out_time        (out_time),
      .o_axi_arvalid     (o_axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .o_axi_araddr      (o_axi_araddr),
      .o_axi_arlen       (o_axi_arlen),
      .o_axi_arsize      (o_axi_arsize),
      .o_axi_arburst     (o_axi_arburst),
      .o_axi_arid        (o_axi_arid),
      .o_axi_arcache     (o_axi_arcache),
      .o_axi_arprot      (o_axi_arprot),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (o_axi_rready),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .i_axi_rid         (i_axi_rid),
      .o_axi_awvalid     (o_axi_awvalid),
      .i_axi_awready     (i_axi_awready),
      .o_axi_awaddr      (o_axi_awaddr),
      .o_axi_awlen       (o_axi_awlen),
      .o_axi_awsize      (o_axi_awsize),
      .o_axi_awburst     (o_axi_awburst),
      .o_axi_awid        (o_axi_awid),
      .o_axi_awcache     (o_axi_awcache),
      .o_axi_awprot      (o_axi_awprot),
      .o_axi_wvalid      (o_axi_wvalid),
      .i_axi_wready      (i_axi_wready),
      .o_axi_wdata       (o_axi_wdata),
      .o_axi_wstrb       (o_axi_wstrb),
      .o_axi_wlast       (o_axi_wlast),
      .i_axi_bvalid      (i_axi_bvalid),
      .o_axi_bready      (o_axi_bready),
      .i_axi_bresp       (i_axi_bresp),
      .i_axi_bid         (i_axi_bid),
      .i_ring_cfg        (ring_cfg),
      .i_ring_en         (ring_en),
      .i_ring_abort      (ring_abort),
      .i_ring_tail       (ring_tail),
      .i_ring_tail_wr    (ring_tail_wr),
      .o_ring_head       (ring_head),
      .o_ring_state      (ring_state),
      .i_desc_lead       (desc_lead),
      .i_flush           (flush),
      .o_busy            (dma_busy),
      .i_sym_valid       (sym_valid),
      .i_sym             (sym),
      .o_sym_ready       (sym_ready),
      .o_desc_res_valid  (desc_res_valid),
      .o_desc_res        (desc_res),
      .o_grid_done_valid (grid_done_valid),
      .o_grid_done       (grid_done),
      .o_grid_err_valid  (grid_err_valid),
      .o_grid_err        (grid_err),
      .i_job_zero_valid  (job_zero_valid),
      .i_job_zero        (job_zero),
      .o_grid_wvalid     (grid_wvalid),
      .o_grid_wbeat      (grid_wbeat),
      .i_grid_wready     (grid_wready),
      .i_slot_free       (slot_free),
      .o_evt             (evt[EVT_SRC_DMA])
  );

  // GRID STORE
  tba_grid u_grid (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wvalid          (grid_wvalid),
      .i_wbeat           (grid_wbeat),
      .o_wready          (grid_wready),
      .i_job_start_valid (job_start_valid),
      .i_job_start       (job_start),
      .o_job_start_ready (job_start_ready),
      .o_bin_valid       (bin_valid),
      .o_bin             (bin),
      .o_bin_sop         (bin_sop),
      .o_bin_job         (bin_job),
      .o_slot_free       (slot_free),
      .o_busy            (grid_busy)
  );

  // SCHEDULER
  tba_sched u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_out_time        (out_time),
      .i_rec_valid       (rec_valid),
      .i_rec             (rec),
      .i_flush           (flush),
      .i_abort           (ring_abort),
      .o_busy            (sched_busy),
      .o_sym_valid       (sym_valid),
      .o_sym             (sym),
      .i_sym_ready       (sym_ready),
      .i_desc_res_valid  (desc_res_valid),
      .i_desc_res        (desc_res),
      .i_grid_done_valid (grid_done_valid),
      .i_grid_done       (grid_done),
      .i_grid_err_valid  (grid_err_valid),
      .i_grid_err        (grid_err),
      .o_job_zero_valid  (job_zero_valid),
      .o_job_zero        (job_zero),
      .o_job_start_valid (job_start_valid),
      .o_job_start       (job_start),
      .i_job_start_ready (job_start_ready),
      .i_job_done_valid  (job_done_valid),
      .i_job_done        (job_done),
      .o_play_valid      (play_valid),
      .o_play            (play),
      .i_play_ready      (play_ready),
      .i_page_free_valid (page_free_valid),
      .i_page_free       (page_free),
      .o_evt             (evt[EVT_SRC_SCHED])
  );

  // IFFT
  // The downlink counts FFT saturation per cycle and keeps no per-symbol status, so the FFT is
  // built without the job lanes of the saturation event.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [tba_fft_pkg::N_TAG-1:0] fft_sat_job_valid;
  job_id_t [tba_fft_pkg::N_TAG-1:0] fft_sat_job;
  /* verilator lint_on UNUSEDSIGNAL */

  tba_fft #(
      .SAT_JOBS(1'b0)
  ) u_fft (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bin_valid      (bin_valid),
      .i_bin            (bin),
      .i_bin_sop        (bin_sop),
      .i_bin_job        (bin_job),
      .o_pool_we        (pool_we),
      .o_pool_page      (pool_wr_page),
      .o_pool_addr      (pool_wr_addr),
      .o_pool_wdata     (pool_wr_data),
      .o_job_done_valid (job_done_valid),
      .o_job_done       (job_done),
      .o_busy           (fft_busy),
      .o_evt            (evt[EVT_SRC_FFT]),
      .o_sat_job_valid  (fft_sat_job_valid),
      .o_sat_job        (fft_sat_job)
  );

  // PAGE POOL
  tba_pool u_pool (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_en    (pool_we),
      .i_wr_page  (pool_wr_page),
      .i_wr_addr  (pool_wr_addr),
      .i_wr_data  (pool_wr_data),
      .i_rd_en    (pool_rd_en),
      .i_rd_page  (pool_rd_page),
      .i_rd_addr  (pool_rd_addr),
      .o_rd_valid (pool_rd_valid),
      .o_rd_data  (pool_rd_data)
  );

  // CYCLIC PREFIX AND WINDOWING
  tba_cpw u_cpw (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_out_time        (out_time),
      .i_locked          (locked),
      .i_lock            (lock),
      .i_out_sof         (out_sof),
      .i_flush           (flush),
      .i_tbl_wr          (tbl_wr),
      .i_play_valid      (play_valid),
      .i_play            (play),
      .o_play_ready      (play_ready),
      .o_page_free_valid (page_free_valid),
      .o_page_free       (page_free),
      .o_pool_rd_en      (pool_rd_en),
      .o_pool_rd_page    (pool_rd_page),
      .o_pool_rd_addr    (pool_rd_addr),
      .i_pool_rd_valid   (pool_rd_valid),
      .i_pool_rd_data    (pool_rd_data),
      .o_beat            (cpw_beat),
      .o_busy            (cpw_busy),
      .o_evt             (evt[EVT_SRC_CPW])
  );

  // INTERPOLATION
  tba_duc u_duc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_lock  (lock),
      .i_beat  (cpw_beat),
      .o_beat  (duc_beat),
      .o_evt   (evt[EVT_SRC_DUC])
  );

  // MIXER
  tba_mix u_mix (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_lock  (lock),
      .i_cfg   (cfg),
      .i_beat  (duc_beat),
      .o_beat  (mix_beat),
      .o_evt   (evt[EVT_SRC_MIX])
  );

  // PEAK CANCELLATION
  tba_cfr u_cfr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_lock  (lock),
      .i_cfg   (cfg),
      .i_tbl_wr(tbl_wr),
      .i_beat  (mix_beat),
      .o_beat  (cfr_beat),
      .o_evt   (evt[EVT_SRC_CFR])
  );

  // DAC PORTS
  tba_dac u_dac (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_beat           (cfr_beat),
      .o_dac_valid      (o_dac_valid),
      .o_dac_iq         (o_dac_iq),
      .o_meter          (meter),
      .i_meter_clr_peak (meter_clr_peak),
      .i_meter_clr_clip (meter_clr_clip),
      .o_evt            (evt[EVT_SRC_DAC])
  );

endmodule
