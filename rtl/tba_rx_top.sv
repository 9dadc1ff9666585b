// Touba-LPHY receive block: four ADC ports to frequency-domain uplink slots in DDR.
module tba_rx_top
  import tba_pkg::*;
  import tba_rx_pkg::*;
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

    // AXI4 write master to DDR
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

    // ADC sample ports, I in [15:0] and Q in [31:16]
    input  logic                       i_adc_valid,
    input  logic [N_ANT-1:0][31:0]     i_adc_iq,

    output logic                       o_irq
);

  // CONFIGURATION AND COMMANDS
  rx_cfg_t                               cfg;
  logic                                  commit;
  logic                                  commit_req;
  logic [RX_ADVANCE_W-1:0]               rx_advance;
  logic [9:0]                            sfn_init;
  logic                                  relock;
  rx_ring_cfg_t [N_RING-1:0]             ring_cfg;
  logic [N_RING-1:0]                     ring_run;
  logic [N_RING-1:0]                     ring_clr;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]  ring_cons;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]  ring_prod;
  logic [N_RING-1:0][1:0]                ring_state;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]  ring_err_slot;
  logic [N_RING-1:0][31:0]               ring_seq;
  rx_evt_t [N_RX_EVT_SRC-1:0]            evt;
  rx_slot_evt_t                          slot_evt;
  meter_t [N_ANT-1:0]                    meter;
  logic [N_ANT-1:0]                      meter_clr_peak;
  logic [N_ANT-1:0]                      meter_clr_clip;
  logic [RX_PAGE_W:0]                    free_cnt;
  logic [RX_PAGE_W:0]                    free_min;
  logic [$clog2(RX_SYM_QUEUE+1)-1:0]     sym_room;
  logic [$clog2(RX_PRACH_QUEUE+1)-1:0]   prach_room;

  // TIME BASE
  logic                                  locked;
  logic                                  lock;
  logic                                  flushing;
  logic                                  flush_busy;
  logic [13:0]                           frame_status;
  adc_tick_t                             tick;
  logic                                  rec_valid;
  rx_rec_t                               rec;
  logic                                  prach_rec_valid;
  prach_rec_t                            prach_rec;

  // SAMPLE PATH
  adc_beat_t                             adc_beat;
  rx_beat_t                              ddc_beat;

  // JOBS AND PAGES
  logic                                  win_job_valid;
  rx_job_t                               win_job;
  logic                                  prach_job_valid;
  rx_job_t                               prach_job;
  logic                                  win_take;
  logic                                  prach_take;
  logic                                  prach_page_ready;
  logic                                  page_ready;
  logic [RX_PAGE_W-1:0]                  page;
  logic                                  win_ret_valid;
  logic [RX_PAGE_W-1:0]                  win_ret_page;
  logic                                  win_ret_ready;
  logic                                  prach_ret_valid;
  logic [RX_PAGE_W-1:0]                  prach_ret_page;
  logic                                  prach_ret_ready;
  logic                                  sym_tail;
  logic                                  fft_ret_valid;
  logic [RX_PAGE_W-1:0]                  fft_ret_page;
  logic                                  fft_ret_ready;
  logic                                  pack_free_valid;
  logic [RX_PAGE_W-1:0]                  pack_free_page;
  logic                                  fft_job_valid;
  logic                                  fft_job_ready;
  rx_job_t                               fft_job;
  logic                                  done_valid;
  logic                                  done_ready;
  rx_job_t                               done;
  logic                                  blk_valid;
  logic                                  blk_ready;
  rx_blk_t                               blk;
  logic                                  beat_valid;
  logic                                  beat_ready;
  logic                                  beat_sat;
  logic [AXI_DATA_W-1:0]                 beat_data;

  // POOL PORTS
  logic [RX_POOL_PORTS-1:0]                     pool_we;
  logic [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0]      pool_wr_page;
  logic [RX_POOL_PORTS-1:0][7:0]                pool_wr_addr;
  cplx16_t [RX_POOL_PORTS-1:0]                  pool_wr_data;
  logic [RX_POOL_PORTS-1:0]                     pool_re;
  logic [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0]      pool_rd_page;
  logic [RX_POOL_PORTS-1:0][7:0]                pool_rd_addr;
  logic [RX_POOL_PORTS-1:0]                     pool_rd_valid;
  cplx16_t [RX_POOL_PORTS-1:0]                  pool_rd_data;
  logic                                         win_we;
  logic [RX_PAGE_W-1:0]                         win_wr_page;
  logic [7:0]                                   win_wr_addr;
  cplx16_t                                      win_wr_data;
  logic                                         prach_we;
  logic                                         prach_wready;
  logic [RX_PAGE_W-1:0]                         prach_wr_page;
  logic [7:0]                                   prach_wr_addr;
  cplx16_t                                      prach_wr_data;

  // BUSY
  logic                                  win_busy;
  logic                                  prach_busy;
  logic                                  prach_occ_busy;
  logic                                  prach_cap_busy;
  logic                                  sched_busy;
  logic                                  fft_busy;
  logic                                  pack_busy;
  logic                                  dma_busy;

  assign flush_busy = win_busy || prach_busy || sched_busy || fft_busy || pack_busy || dma_busy;

  // REGISTERS
  tba_rx_regs u_regs (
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
      .i_commit         (commit),
      .o_commit_req     (commit_req),
      .o_rx_advance     (rx_advance),
      .o_sfn_init       (sfn_init),
      .o_relock         (relock),
      .o_ring_cfg       (ring_cfg),
      .o_ring_run       (ring_run),
      .o_ring_clr       (ring_clr),
      .o_ring_cons      (ring_cons),
      .i_ring_prod      (ring_prod),
      .i_ring_state     (ring_state),
      .i_ring_err_slot  (ring_err_slot),
      .i_ring_seq       (ring_seq),
      .i_locked         (locked),
      .i_flush_busy     (flushing),
      .i_frame_status   (frame_status),
      .i_free_cnt       (free_cnt),
      .i_free_min       (free_min),
      .i_evt            (evt),
      .i_slot_evt       (slot_evt),
      .i_meter          (meter),
      .o_meter_clr_peak (meter_clr_peak),
      .o_meter_clr_clip (meter_clr_clip),
      .o_irq            (o_irq)
  );

  // TIME BASE
  tba_rx_timer u_timer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_frame_pulse   (i_frame_pulse),
      .i_adc_valid     (i_adc_valid),
      .i_cfg           (cfg),
      .i_commit_req    (commit_req),
      .o_commit        (commit),
      .i_rx_advance    (rx_advance),
      .i_sfn_init      (sfn_init),
      .i_relock        (relock),
      .i_flush_busy    (flush_busy),
      .o_locked        (locked),
      .o_lock          (lock),
      .o_flushing      (flushing),
      .o_tick          (tick),
      .o_frame_status  (frame_status),
      .o_rec_valid     (rec_valid),
      .o_rec           (rec),
      .o_evt           (evt[RX_SRC_TIMER])
  );

  // ADC PORTS
  tba_adc u_adc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_adc_valid      (i_adc_valid),
      .i_adc_iq         (i_adc_iq),
      .i_tick           (tick),
      .i_cfg            (cfg),
      .o_beat           (adc_beat),
      .o_meter          (meter),
      .i_meter_clr_peak (meter_clr_peak),
      .i_meter_clr_clip (meter_clr_clip),
      .o_evt            (evt[RX_SRC_ADC])
  );

  // DIGITAL DOWN-CONVERSION
  tba_ddc u_ddc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_lock  (lock),
      .i_cfg   (cfg),
      .i_beat  (adc_beat),
      .o_beat  (ddc_beat),
      .o_evt   (evt[RX_SRC_DDC])
  );

  // FFT WINDOWS
  tba_rxwin u_win (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flushing),
      .i_beat         (ddc_beat),
      .i_rec_valid    (rec_valid),
      .i_rec          (rec),
      .i_sym_room     (sym_room),
      .o_take         (win_take),
      .i_page_ready   (page_ready),
      .i_page         (page),
      .o_ret_valid    (win_ret_valid),
      .o_ret_page     (win_ret_page),
      .i_ret_ready    (win_ret_ready),
      .o_pool_we      (win_we),
      .o_pool_page    (win_wr_page),
      .o_pool_addr    (win_wr_addr),
      .o_pool_wdata   (win_wr_data),
      .o_job_valid    (win_job_valid),
      .o_job          (win_job),
      .o_sym_tail     (sym_tail),
      .o_busy         (win_busy),
      .o_evt          (evt[RX_SRC_WIN])
  );

  // PRACH EXTRACTION
  tba_prach_occ u_prach_occ (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tick      (tick),
      .i_cfg       (cfg),
      .i_sfn       (frame_status[9:0]),
      .i_flush     (flushing),
      .o_occ_valid (prach_rec_valid),
      .o_occ       (prach_rec),
      .o_busy      (prach_occ_busy)
  );

  // Only one take per cycle is served, and a window take goes first
  assign prach_page_ready = page_ready && !win_take;

  tba_prach u_prach (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flushing),
      .i_lock         (lock),
      .i_beat         (ddc_beat),
      .i_occ_valid    (prach_rec_valid),
      .i_occ          (prach_rec),
      .i_prach_room   (prach_room),
      .o_take         (prach_take),
      .i_page_ready   (prach_page_ready),
      .i_page         (page),
      .o_ret_valid    (prach_ret_valid),
      .o_ret_page     (prach_ret_page),
      .i_ret_ready    (prach_ret_ready),
      .o_pool_we      (prach_we),
      .o_pool_page    (prach_wr_page),
      .o_pool_addr    (prach_wr_addr),
      .o_pool_wdata   (prach_wr_data),
      .i_pool_wready  (prach_wready),
      .o_job_valid    (prach_job_valid),
      .o_job          (prach_job),
      .o_busy         (prach_cap_busy),
      .o_evt          (evt[RX_SRC_PRACH])
  );

  assign prach_busy = prach_occ_busy || prach_cap_busy;

  // JOB QUEUE AND PAGE ALLOCATION
  tba_rxsched u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (flushing),
      .i_sym_job_valid   (win_job_valid),
      .i_sym_job         (win_job),
      .i_prach_job_valid (prach_job_valid),
      .i_prach_job       (prach_job),
      .i_sym_tail        (sym_tail),
      .o_job_valid       (fft_job_valid),
      .o_job             (fft_job),
      .i_job_ready       (fft_job_ready),
      .i_win_take        (win_take),
      .i_prach_take      (prach_take),
      .o_page_ready      (page_ready),
      .o_page            (page),
      .i_fft_ret_valid   (fft_ret_valid),
      .i_fft_ret_page    (fft_ret_page),
      .o_fft_ret_ready   (fft_ret_ready),
      .i_win_ret_valid   (win_ret_valid),
      .i_win_ret_page    (win_ret_page),
      .o_win_ret_ready   (win_ret_ready),
      .i_prach_ret_valid (prach_ret_valid),
      .i_prach_ret_page  (prach_ret_page),
      .o_prach_ret_ready (prach_ret_ready),
      .i_free_valid      (pack_free_valid),
      .i_free_page       (pack_free_page),
      .o_sym_room        (sym_room),
      .o_prach_room      (prach_room),
      .o_free_cnt        (free_cnt),
      .o_free_min        (free_min),
      .o_busy            (sched_busy)
  );

  // POOL WRITE PORT OF WINDOWS AND CAPTURES
  // Window samples never wait, so a capture write waits while a window writes
  assign prach_wready = !win_we;
  assign pool_we[RX_POOL_PORT_WIN]      = win_we || prach_we;
  assign pool_wr_page[RX_POOL_PORT_WIN] = win_we ? win_wr_page : prach_wr_page;
  assign pool_wr_addr[RX_POOL_PORT_WIN] = win_we ? win_wr_addr : prach_wr_addr;
  assign pool_wr_data[RX_POOL_PORT_WIN] = win_we ? win_wr_data : prach_wr_data;

  // RECEIVE POOL
  tba_rx_pool u_pool (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_en    (pool_we),
      .i_wr_page  (pool_wr_page),
      .i_wr_addr  (pool_wr_addr),
      .i_wr_data  (pool_wr_data),
      .i_rd_en    (pool_re),
      .i_rd_page  (pool_rd_page),
      .i_rd_addr  (pool_rd_addr),
      .o_rd_valid (pool_rd_valid),
      .o_rd_data  (pool_rd_data)
  );

  // FORWARD FFT
  tba_rxfft u_fft (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (fft_job_valid),
      .i_job          (fft_job),
      .o_job_ready    (fft_job_ready),
      .o_rd_en        (pool_re[RX_POOL_PORT_FFT]),
      .o_rd_page      (pool_rd_page[RX_POOL_PORT_FFT]),
      .o_rd_addr      (pool_rd_addr[RX_POOL_PORT_FFT]),
      .i_rd_valid     (pool_rd_valid[RX_POOL_PORT_FFT]),
      .i_rd_data      (pool_rd_data[RX_POOL_PORT_FFT]),
      .o_wr_en        (pool_we[RX_POOL_PORT_FFT]),
      .o_wr_page      (pool_wr_page[RX_POOL_PORT_FFT]),
      .o_wr_addr      (pool_wr_addr[RX_POOL_PORT_FFT]),
      .o_wr_data      (pool_wr_data[RX_POOL_PORT_FFT]),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .i_done_ready   (done_ready),
      .o_ret_valid    (fft_ret_valid),
      .o_ret_page     (fft_ret_page),
      .i_ret_ready    (fft_ret_ready),
      .o_busy         (fft_busy),
      .o_evt          (evt[RX_SRC_FFT])
  );

  // BIN PACKING
  tba_rxpack u_pack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_done_valid   (done_valid),
      .i_done         (done),
      .o_done_ready   (done_ready),
      .o_rd_en        (pool_re[RX_POOL_PORT_WIN]),
      .o_rd_page      (pool_rd_page[RX_POOL_PORT_WIN]),
      .o_rd_addr      (pool_rd_addr[RX_POOL_PORT_WIN]),
      .i_rd_valid     (pool_rd_valid[RX_POOL_PORT_WIN]),
      .i_rd_data      (pool_rd_data[RX_POOL_PORT_WIN]),
      .o_free_valid   (pack_free_valid),
      .o_free_page    (pack_free_page),
      .o_blk_valid    (blk_valid),
      .o_blk          (blk),
      .i_blk_ready    (blk_ready),
      .o_beat_valid   (beat_valid),
      .o_beat_data    (beat_data),
      .o_beat_sat     (beat_sat),
      .i_beat_ready   (beat_ready),
      .o_busy         (pack_busy),
      .o_evt          (evt[RX_SRC_PACK])
  );

  // WRITE DMA
  tba_rxdma u_dma (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flushing),
      .i_blk_valid     (blk_valid),
      .i_blk           (blk),
      .o_blk_ready     (blk_ready),
      .i_beat_valid    (beat_valid),
      .i_beat_data     (beat_data),
      .i_beat_sat      (beat_sat),
      .o_beat_ready    (beat_ready),
      .i_ring_cfg      (ring_cfg),
      .i_ring_run      (ring_run),
      .i_ring_clr      (ring_clr),
      .i_ring_cons     (ring_cons),
      .o_ring_prod     (ring_prod),
      .o_ring_state    (ring_state),
      .o_ring_err_slot (ring_err_slot),
      .o_ring_seq      (ring_seq),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awcache   (o_axi_awcache),
      .o_axi_awprot    (o_axi_awprot),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready),
      .i_axi_bresp     (i_axi_bresp),
      .i_axi_bid       (i_axi_bid),
      .o_slot_evt      (slot_evt),
      .o_busy          (dma_busy),
      .o_evt           (evt[RX_SRC_DMA])
  );

endmodule
