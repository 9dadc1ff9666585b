// Downlink core: registers, timing, grid store, IFFT, CP, interpolation, mixing, CFR and DAC ports.
module tba_dl_core
  import tba_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter logic [7:0] INGRESS_ID = 8'h31
) (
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

    // Timing
    input logic i_frame_pulse,

    // DAC sample ports, I in [15:0] and Q in [31:16]
    output logic                   o_dac_valid,
    output logic [N_ANT-1:0][31:0] o_dac_iq,

    output logic o_irq,

    // Ingress: time base and settings
    output cyc_t                   o_out_time,
    output logic                   o_flush,
    output logic                   o_locked,
    output cfg_t                   o_cfg,
    output logic [DESC_LEAD_W-1:0] o_desc_lead,

    // Ingress: symbols, jobs and grid beats
    output logic                                  o_sym_valid,
    output dma_sym_t                              o_sym,
    input  logic                                  i_sym_ready,
    input  logic                                  i_desc_res_valid,
    input  desc_res_t                             i_desc_res,
    input  logic                                  i_grid_done_valid,
    input  job_id_t                               i_grid_done,
    input  logic                                  i_grid_err_valid,
    input  job_id_t                               i_grid_err,
    output logic                                  o_job_zero_valid,
    output job_zero_t                             o_job_zero,
    input  logic                                  i_grid_wvalid,
    input  grid_beat_t                            i_grid_wbeat,
    output logic                                  o_grid_wready,
    output logic       [N_STREAM-1:0]             o_slot_free,
    input  logic       [N_STREAM-1:0][MAX_RB-1:0] i_rb_written,
    input  logic       [   N_CAR-1:0]             i_abort,
    input  logic                                  i_ingress_busy,
    input  evt_t                                  i_ingress_evt,

    // Ingress register page, 0x100 to 0x17F
    output logic        o_page_wr_fire,
    output addr_t       o_page_wr_addr,
    output word_t       o_page_wr_data,
    output strb_t       o_page_wr_strb,
    input  logic        i_page_wr_ok,
    output addr_t       o_page_rd_addr,
    input  word_t       i_page_rd_data,
    input  logic        i_page_rd_hit,
    input  logic  [1:0] i_page_irq
);

  // CONFIGURATION AND COMMANDS
  cfg_t                        cfg;
  logic      [DESC_LEAD_W-1:0] desc_lead;
  tbl_wr_t                     tbl_wr;
  logic                        commit;
  logic                        commit_req;
  logic      [  ADVANCE_W-1:0] advance;
  logic      [            9:0] sfn_init;
  logic                        relock;
  evt_t      [  N_EVT_SRC-1:0] evt;
  meter_t    [      N_ANT-1:0] meter;
  logic      [      N_ANT-1:0] meter_clr_peak;
  logic      [      N_ANT-1:0] meter_clr_clip;

  // TIME BASE
  logic                        locked;
  cyc_t                        out_time;
  logic                        flush;
  logic                        lock;
  logic                        flush_busy;
  logic                        flushing;
  logic                        out_sof;
  logic      [           13:0] frame_status;
  logic                        rec_valid;
  sym_rec_t                    rec;

  // FRONT END
  logic                        job_start_valid;
  logic                        job_start_ready;
  ifft_job_t                   job_start;
  logic                        bin_valid;
  cplx16_t                     bin;
  logic                        bin_sop;
  ifft_job_t                   bin_job;
  logic                        pool_we;
  logic      [     PAGE_W-1:0] pool_wr_page;
  logic      [            7:0] pool_wr_addr;
  cplx16_t                     pool_wr_data;
  logic                        job_done_valid;
  job_id_t                     job_done;
  logic                        play_valid;
  logic                        play_ready;
  play_t                       play;
  logic                        page_free_valid;
  logic      [     PAGE_W-1:0] page_free;
  logic                        pool_rd_en;
  logic      [     PAGE_W-1:0] pool_rd_page;
  logic      [            7:0] pool_rd_addr;
  logic                        pool_rd_valid;
  cplx16_t                     pool_rd_data;
  logic                        sched_busy;
  logic                        grid_busy;
  logic                        fft_busy;
  logic                        cpw_busy;

  // BACK END
  bb_beat_t                    cpw_beat;
  duc_beat_t                   duc_beat;
  ant_beat_t                   mix_beat;
  ant_beat_t                   cfr_beat;

  // INGRESS STATUS
  assign flush_busy       = i_ingress_busy || sched_busy || grid_busy || fft_busy || cpw_busy;
  assign evt[EVT_SRC_DMA] = i_ingress_evt;

  // REGISTERS
  tba_regs #(
      .INGRESS_ID(INGRESS_ID)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awprot   (i_axil_awprot),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arprot   (i_axil_arprot),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_cfg           (cfg),
      .o_tbl_wr        (tbl_wr),
      .i_commit        (commit),
      .o_commit_req    (commit_req),
      .o_advance       (advance),
      .o_desc_lead     (desc_lead),
      .o_sfn_init      (sfn_init),
      .o_relock        (relock),
      .o_page_wr_fire  (o_page_wr_fire),
      .o_page_wr_addr  (o_page_wr_addr),
      .o_page_wr_data  (o_page_wr_data),
      .o_page_wr_strb  (o_page_wr_strb),
      .i_page_wr_ok    (i_page_wr_ok),
      .o_page_rd_addr  (o_page_rd_addr),
      .i_page_rd_data  (i_page_rd_data),
      .i_page_rd_hit   (i_page_rd_hit),
      .i_page_irq      (i_page_irq),
      .i_locked        (locked),
      .i_flush_busy    (flushing),
      .i_out_time      (out_time),
      .i_frame_status  (frame_status),
      .i_evt           (evt),
      .i_meter         (meter),
      .o_meter_clr_peak(meter_clr_peak),
      .o_meter_clr_clip(meter_clr_clip),
      .o_irq           (o_irq)
  );

  // TIMER
  tba_timer u_timer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_pulse (i_frame_pulse),
      .i_cfg         (cfg),
      .i_commit_req  (commit_req),
      .o_commit      (commit),
      .i_advance     (advance),
      .i_sfn_init    (sfn_init),
      .i_relock      (relock),
      .i_flush_busy  (flush_busy),
      .o_locked      (locked),
      .o_lock        (lock),
      .o_flush       (flush),
      .o_flushing    (flushing),
      .o_out_time    (out_time),
      .o_out_sof     (out_sof),
      .o_frame_status(frame_status),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .o_evt         (evt[EVT_SRC_TIMER])
  );

  // GRID STORE
  tba_grid u_grid (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wvalid         (i_grid_wvalid),
      .i_wbeat          (i_grid_wbeat),
      .o_wready         (o_grid_wready),
      .i_job_start_valid(job_start_valid),
      .i_job_start      (job_start),
      .o_job_start_ready(job_start_ready),
      .i_rb_written     (i_rb_written),
      .o_bin_valid      (bin_valid),
      .o_bin            (bin),
      .o_bin_sop        (bin_sop),
      .o_bin_job        (bin_job),
      .o_slot_free      (o_slot_free),
      .o_busy           (grid_busy)
  );

  // SCHEDULER
  tba_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_time       (out_time),
      .i_rec_valid      (rec_valid),
      .i_rec            (rec),
      .i_flush          (flush),
      .i_abort          (i_abort),
      .o_busy           (sched_busy),
      .o_sym_valid      (o_sym_valid),
      .o_sym            (o_sym),
      .i_sym_ready      (i_sym_ready),
      .i_desc_res_valid (i_desc_res_valid),
      .i_desc_res       (i_desc_res),
      .i_grid_done_valid(i_grid_done_valid),
      .i_grid_done      (i_grid_done),
      .i_grid_err_valid (i_grid_err_valid),
      .i_grid_err       (i_grid_err),
      .o_job_zero_valid (o_job_zero_valid),
      .o_job_zero       (o_job_zero),
      .o_job_start_valid(job_start_valid),
      .o_job_start      (job_start),
      .i_job_start_ready(job_start_ready),
      .i_job_done_valid (job_done_valid),
      .i_job_done       (job_done),
      .o_play_valid     (play_valid),
      .o_play           (play),
      .i_play_ready     (play_ready),
      .i_page_free_valid(page_free_valid),
      .i_page_free      (page_free),
      .o_evt            (evt[EVT_SRC_SCHED])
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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bin_valid     (bin_valid),
      .i_bin           (bin),
      .i_bin_sop       (bin_sop),
      .i_bin_job       (bin_job),
      .o_pool_we       (pool_we),
      .o_pool_page     (pool_wr_page),
      .o_pool_addr     (pool_wr_addr),
      .o_pool_wdata    (pool_wr_data),
      .o_job_done_valid(job_done_valid),
      .o_job_done      (job_done),
      .o_busy          (fft_busy),
      .o_evt           (evt[EVT_SRC_FFT]),
      .o_sat_job_valid (fft_sat_job_valid),
      .o_sat_job       (fft_sat_job)
  );

  // PAGE POOL
  tba_pool u_pool (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_en   (pool_we),
      .i_wr_page (pool_wr_page),
      .i_wr_addr (pool_wr_addr),
      .i_wr_data (pool_wr_data),
      .i_rd_en   (pool_rd_en),
      .i_rd_page (pool_rd_page),
      .i_rd_addr (pool_rd_addr),
      .o_rd_valid(pool_rd_valid),
      .o_rd_data (pool_rd_data)
  );

  // CYCLIC PREFIX AND WINDOWING
  tba_cpw u_cpw (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_time       (out_time),
      .i_locked         (locked),
      .i_lock           (lock),
      .i_out_sof        (out_sof),
      .i_flush          (flush),
      .i_tbl_wr         (tbl_wr),
      .i_play_valid     (play_valid),
      .i_play           (play),
      .o_play_ready     (play_ready),
      .o_page_free_valid(page_free_valid),
      .o_page_free      (page_free),
      .o_pool_rd_en     (pool_rd_en),
      .o_pool_rd_page   (pool_rd_page),
      .o_pool_rd_addr   (pool_rd_addr),
      .i_pool_rd_valid  (pool_rd_valid),
      .i_pool_rd_data   (pool_rd_data),
      .o_beat           (cpw_beat),
      .o_busy           (cpw_busy),
      .o_evt            (evt[EVT_SRC_CPW])
  );

  // INTERPOLATION
  tba_duc u_duc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_lock (lock),
      .i_beat (cpw_beat),
      .o_beat (duc_beat),
      .o_evt  (evt[EVT_SRC_DUC])
  );

  // MIXER
  tba_mix u_mix (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_lock (lock),
      .i_cfg  (cfg),
      .i_beat (duc_beat),
      .o_beat (mix_beat),
      .o_evt  (evt[EVT_SRC_MIX])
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
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_beat          (cfr_beat),
      .o_dac_valid     (o_dac_valid),
      .o_dac_iq        (o_dac_iq),
      .o_meter         (meter),
      .i_meter_clr_peak(meter_clr_peak),
      .i_meter_clr_clip(meter_clr_clip),
      .o_evt           (evt[EVT_SRC_DAC])
  );

  // INGRESS OUTPUTS
  assign o_out_time  = out_time;
  assign o_flush     = flush;
  assign o_locked    = locked;
  assign o_cfg       = cfg;
  assign o_desc_lead = desc_lead;

endmodule
