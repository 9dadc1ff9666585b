// AXI4-Lite register file of the receive block.
module tba_rx_regs
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter int unsigned COUNTER_W = 32
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_axil_awvalid,
    output logic                                                o_axil_awready,
    input  logic         [  AXIL_ADDR_W-1:0]                    i_axil_awaddr,
    input  logic         [              2:0]                    i_axil_awprot,
    input  logic                                                i_axil_wvalid,
    output logic                                                o_axil_wready,
    input  logic         [  AXIL_DATA_W-1:0]                    i_axil_wdata,
    input  logic         [AXIL_DATA_W/8-1:0]                    i_axil_wstrb,
    output logic                                                o_axil_bvalid,
    input  logic                                                i_axil_bready,
    output logic         [              1:0]                    o_axil_bresp,
    input  logic                                                i_axil_arvalid,
    output logic                                                o_axil_arready,
    input  logic         [  AXIL_ADDR_W-1:0]                    i_axil_araddr,
    input  logic         [              2:0]                    i_axil_arprot,
    output logic                                                o_axil_rvalid,
    input  logic                                                i_axil_rready,
    output logic         [  AXIL_DATA_W-1:0]                    o_axil_rdata,
    output logic         [              1:0]                    o_axil_rresp,
    output rx_cfg_t                                             o_cfg,
    input  logic                                                i_commit,
    output logic                                                o_commit_req,
    output logic         [ RX_ADVANCE_W-1:0]                    o_rx_advance,
    output logic         [              9:0]                    o_sfn_init,
    output logic                                                o_relock,
    output rx_ring_cfg_t [       N_RING-1:0]                    o_ring_cfg,
    output logic         [       N_RING-1:0]                    o_ring_run,
    output logic         [       N_RING-1:0]                    o_ring_clr,
    output logic         [       N_RING-1:0][RX_RING_IDX_W-1:0] o_ring_cons,
    input  logic         [       N_RING-1:0][RX_RING_IDX_W-1:0] i_ring_prod,
    input  logic         [       N_RING-1:0][              1:0] i_ring_state,
    input  logic         [       N_RING-1:0][RX_RING_IDX_W-1:0] i_ring_err_slot,
    input  logic         [       N_RING-1:0][             31:0] i_ring_seq,
    input  logic                                                i_locked,
    input  logic                                                i_flush_busy,
    input  logic         [             13:0]                    i_frame_status,
    input  logic         [      RX_PAGE_W:0]                    i_free_cnt,
    input  logic         [      RX_PAGE_W:0]                    i_free_min,
    input  rx_evt_t      [ N_RX_EVT_SRC-1:0]                    i_evt,
    input  rx_slot_evt_t                                        i_slot_evt,
    input  meter_t       [        N_ANT-1:0]                    i_meter,
    output logic         [        N_ANT-1:0]                    o_meter_clr_peak,
    output logic         [        N_ANT-1:0]                    o_meter_clr_clip,
    output logic                                                o_irq
);

  // CONSTANTS
  localparam logic [RX_ADVANCE_W-1:0] ADVANCE_LIMIT = RX_ADVANCE_W'(RX_ADVANCE_MAX);
  localparam logic [1:0] UPPTS_MAX = 2'd2;
  localparam int unsigned RB_MIN = 6;
  localparam logic [2:0] PRACH_FORMAT_MAX = 3'd4;
  localparam int unsigned METER_OFFSET_W = 4;  // 16 bytes per antenna
  localparam addr_t METER_BLOCK_MASK = ~addr_t'((N_ANT << METER_OFFSET_W) - 1);
  localparam int unsigned POOL_MIN_LSB = 16;

  typedef logic [N_SUBFRAME-1:0][1:0] tdd_t;

  // Reset value of both banks
  function automatic rx_cfg_t cfg_reset();
    rx_cfg_t cfg;
    cfg = '0;
    for (int unsigned sf = 0; sf < N_SUBFRAME; sf++) begin
      cfg.tdd_pattern[sf] = SF_UL;
    end
    for (int unsigned c = 0; c < N_CAR; c++) begin
      cfg.n_rb[c]      = RB_W'(MAX_RB);
      cfg.fft_shift[c] = RX_FFT_SHIFT_DEFAULT;
    end
    for (int unsigned s = 0; s < N_STREAM; s++) begin
      cfg.gain[s] = 16'h8000;
    end
    cfg.meter_log2 = 5'd10;
    cfg.clip_level = 16'h7FFF;
    return cfg;
  endfunction

  localparam rx_cfg_t CFG_RESET = cfg_reset();

  // A carrier with an RB count outside 6 to 100, or PRACH with a format
  // above 4, enters the frame bank disabled, so no unit acts on it.
  function automatic rx_cfg_t frame_of(rx_cfg_t shadow);
    rx_cfg_t cfg;
    cfg = shadow;
    for (int unsigned c = 0; c < N_CAR; c++) begin
      if (shadow.n_rb[c] < RB_W'(RB_MIN) || shadow.n_rb[c] > RB_W'(MAX_RB)) begin
        cfg.car_en[c] = 1'b0;
      end
      if (shadow.prach[c].format > PRACH_FORMAT_MAX) begin
        cfg.prach[c].en = 1'b0;
      end
    end
    return cfg;
  endfunction

  // BUS PORTS
  logic wr_fire;
  addr_t wr_addr;
  word_t wr_data;
  strb_t wr_strb;
  logic wr_ok;
  addr_t rd_addr;
  word_t rd_data;
  logic rd_hit;

  // REGISTER STATE
  logic commit_req_r;
  logic commit_req_nxt;
  logic relock_r;
  logic relock_nxt;
  logic [RX_ADVANCE_W-1:0] advance_r;
  logic [RX_ADVANCE_W-1:0] advance_nxt;
  logic [9:0] sfn_init_r;
  logic [9:0] sfn_init_nxt;
  tdd_t tdd_r;
  tdd_t tdd_nxt;
  logic [1:0] uppts_r;
  logic [1:0] uppts_nxt;
  logic [4:0] meter_log2_r;
  logic [4:0] meter_log2_nxt;
  logic [15:0] clip_level_r;
  logic [15:0] clip_level_nxt;
  logic [N_ANT-1:0] clr_peak_r;
  logic [N_ANT-1:0] clr_peak_nxt;
  logic [N_ANT-1:0] clr_clip_r;
  logic [N_ANT-1:0] clr_clip_nxt;
  logic locked_r;
  rx_cfg_t shadow;
  rx_cfg_t frame_r;

  // GROUPS
  logic glob_wr_ok;
  word_t glob_rd_data;
  logic glob_rd_hit;
  logic meter_wr_ok;
  word_t meter_rd_data;
  logic meter_rd_hit;
  logic [N_CAR-1:0] car_wr_ok;
  word_t [N_CAR-1:0] car_rd_data;
  logic [N_CAR-1:0] car_rd_hit;
  logic [N_RING-1:0] ring_wr_ok;
  word_t [N_RING-1:0] ring_rd_data;
  logic [N_RING-1:0] ring_rd_hit;
  logic cnt_wr_ok;
  word_t cnt_rd_data;
  logic cnt_rd_hit;
  logic [N_RX_IRQ-1:0] irq_set;

  // AXI CHANNELS
  tba_regs_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_wr_fire     (wr_fire),
      .o_wr_addr     (wr_addr),
      .o_wr_data     (wr_data),
      .o_wr_strb     (wr_strb),
      .i_wr_hold     (1'b0),
      .i_wr_ok       (wr_ok),
      .o_rd_addr     (rd_addr),
      .i_rd_data     (rd_data),
      .i_rd_hit      (rd_hit)
  );

  // GLOBAL REGISTERS
  // One decode serves reads and the read-modify-write of byte strobes.
  function automatic word_t glob_word(addr_t addr, output logic hit);
    word_t word;
    word = '0;
    hit  = 1'b1;
    unique case (addr)
      RX_REG_ID:           word = RX_BLOCK_ID;
      RX_REG_VERSION:      word = RX_BLOCK_VERSION;
      RX_REG_CTRL:         word = word_t'(commit_req_r);
      RX_REG_STATUS:       word = word_t'({i_flush_busy, commit_req_r, i_locked});
      RX_REG_ADVANCE:      word = word_t'(advance_r);
      RX_REG_SFN_INIT:     word = word_t'(sfn_init_r);
      RX_REG_FRAME_STATUS: word = word_t'(i_frame_status);
      RX_REG_POOL_STATUS:  word = word_t'(i_free_cnt) | (word_t'(i_free_min) << POOL_MIN_LSB);
      RX_REG_TDD_PATTERN:  word = word_t'(tdd_r);
      RX_REG_UPPTS:        word = word_t'(uppts_r);
      RX_REG_METER_CTRL:   word = word_t'(meter_log2_r);
      RX_REG_CLIP_LEVEL:   word = word_t'(clip_level_r);
      default:             hit = 1'b0;
    endcase
    return word;
  endfunction

  always_comb begin
    logic  known;
    logic  command;  // CTRL bits act only with strobe 0
    word_t merged;

    merged         = merge(glob_word(wr_addr, known), wr_data, wr_strb);
    command        = wr_fire && (wr_addr == RX_REG_CTRL) && wr_strb[0];
    glob_wr_ok     = 1'b0;
    advance_nxt    = advance_r;
    sfn_init_nxt   = sfn_init_r;
    tdd_nxt        = tdd_r;
    uppts_nxt      = uppts_r;
    meter_log2_nxt = meter_log2_r;
    clip_level_nxt = clip_level_r;

    if (wr_fire && known) begin
      glob_wr_ok = 1'b1;
      unique case (wr_addr)
        RX_REG_ADVANCE: begin
          advance_nxt = (merged > word_t'(ADVANCE_LIMIT)) ? ADVANCE_LIMIT : merged[RX_ADVANCE_W-1:0];
        end
        RX_REG_SFN_INIT:    sfn_init_nxt = merged[9:0];
        RX_REG_TDD_PATTERN: tdd_nxt = merged[$bits(tdd_t)-1:0];
        RX_REG_UPPTS: begin
          uppts_nxt = (merged > word_t'(UPPTS_MAX)) ? UPPTS_MAX : merged[1:0];
        end
        RX_REG_METER_CTRL:  meter_log2_nxt = merged[4:0];
        RX_REG_CLIP_LEVEL:  clip_level_nxt = merged[15:0];
        RX_REG_CTRL: begin
        end
        default:            glob_wr_ok = 1'b0;  // read-only
      endcase
    end

    // A request written in the commit cycle stays pending for the next frame
    commit_req_nxt = (command && wr_data[0]) || (commit_req_r && !i_commit);
    relock_nxt     = command && wr_data[1];
  end

  always_comb begin
    glob_rd_data = glob_word(rd_addr, glob_rd_hit);
  end

  // CARRIERS
  for (genvar c = 0; c < N_CAR; c++) begin : g_car
    logic [N_ANT-1:0][15:0] gain;

    tba_rx_regs_car #(
        .BASE(RX_REG_CAR_BASE + addr_t'(c) * RX_REG_CAR_STRIDE)
    ) u_car (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr_fire    (wr_fire),
        .i_wr_addr    (wr_addr),
        .i_wr_data    (wr_data),
        .i_wr_strb    (wr_strb),
        .o_wr_ok      (car_wr_ok[c]),
        .i_rd_addr    (rd_addr),
        .o_rd_data    (car_rd_data[c]),
        .o_rd_hit     (car_rd_hit[c]),
        .o_en         (shadow.car_en[c]),
        .o_n_rb       (shadow.n_rb[c]),
        .o_comp       (shadow.comp[c]),
        .o_cp_ext_mask(shadow.cp_ext_mask[c]),
        .o_fft_shift  (shadow.fft_shift[c]),
        .o_fft_adv    (shadow.fft_adv[c]),
        .o_nco_freq   (shadow.nco_freq[c]),
        .o_gain       (gain),
        .o_prach      (shadow.prach[c])
    );

    for (genvar a = 0; a < N_ANT; a++) begin : g_stream
      assign shadow.gain[N_CAR*a+c] = gain[a];
    end
  end

  assign shadow.tdd_pattern = tdd_r;
  assign shadow.uppts_sym   = uppts_r;
  assign shadow.meter_log2  = meter_log2_r;
  assign shadow.clip_level  = clip_level_r;

  // RINGS
  for (genvar r = 0; r < N_RING; r++) begin : g_ring
    tba_rx_regs_ring #(
        .BASE(RX_REG_RING_BASE + addr_t'(r) * RX_REG_RING_STRIDE)
    ) u_ring (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_fire (wr_fire),
        .i_wr_addr (wr_addr),
        .i_wr_data (wr_data),
        .i_wr_strb (wr_strb),
        .o_wr_ok   (ring_wr_ok[r]),
        .i_rd_addr (rd_addr),
        .o_rd_data (ring_rd_data[r]),
        .o_rd_hit  (ring_rd_hit[r]),
        .o_cfg     (o_ring_cfg[r]),
        .o_run     (o_ring_run[r]),
        .o_clr     (o_ring_clr[r]),
        .o_cons    (o_ring_cons[r]),
        .i_prod    (i_ring_prod[r]),
        .i_state   (i_ring_state[r]),
        .i_err_slot(i_ring_err_slot[r]),
        .i_seq     (i_ring_seq[r])
    );
  end

  // INTERRUPT SOURCES
  // A header error that stops a ring also shows as a bus error, in case
  // the DMA's own bus error event and the stop come apart.
  always_comb begin
    rx_evt_t ring_err;
    ring_err                 = '0;
    ring_err.bus_err         = |i_slot_evt.ring_err;
    irq_set                  = '0;
    irq_set[N_RX_EVT-1:0]    = ring_err;
    irq_set[RX_IRQ_SF_DONE0] = i_slot_evt.sf_done[0];
    irq_set[RX_IRQ_SF_DONE1] = i_slot_evt.sf_done[1];
    irq_set[RX_IRQ_PRACH]    = i_slot_evt.prach_slot;
    irq_set[RX_IRQ_COMMIT]   = i_commit;
    irq_set[RX_IRQ_LOCKED]   = i_locked && !locked_r;
  end

  // COUNTERS AND INTERRUPT
  tba_cnt_bank #(
      .N_EVENT        (N_RX_EVT),
      .N_SOURCE       (N_RX_EVT_SRC),
      .N_STATUS       (N_RX_IRQ),
      .COUNTER_W      (COUNTER_W),
      .IRQ_STATUS_ADDR(RX_REG_IRQ_STATUS),
      .IRQ_ENABLE_ADDR(RX_REG_IRQ_ENABLE),
      .CNT_BASE_ADDR  (RX_REG_CNT_BASE)
  ) u_cnt (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_fire(wr_fire),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_strb(wr_strb),
      .o_wr_ok  (cnt_wr_ok),
      .i_rd_addr(rd_addr),
      .o_rd_data(cnt_rd_data),
      .o_rd_hit (cnt_rd_hit),
      .i_evt    (i_evt),
      .i_irq_set(irq_set),
      .o_irq    (o_irq)
  );

  // METERS
  // Antenna a in address bits [5:4], the register in [3:2]
  always_comb begin
    logic [1:0] ant;
    logic [3:0] offset;
    logic       clear;

    ant          = wr_addr[METER_OFFSET_W+:2];
    offset       = {wr_addr[METER_OFFSET_W-1:2], 2'b00};
    clear        = wr_strb[0] && wr_data[0];
    meter_wr_ok  = 1'b0;
    clr_peak_nxt = '0;
    clr_clip_nxt = '0;
    if (wr_fire && ((wr_addr & METER_BLOCK_MASK) == RX_REG_METER_BASE)) begin
      unique case (offset)
        METER_PEAK[METER_OFFSET_W-1:0]: begin
          meter_wr_ok       = 1'b1;
          clr_peak_nxt[ant] = clear;
        end
        METER_CLIP[METER_OFFSET_W-1:0]: begin
          meter_wr_ok       = 1'b1;
          clr_clip_nxt[ant] = clear;
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    logic [1:0] ant;
    logic [3:0] offset;

    ant           = rd_addr[METER_OFFSET_W+:2];
    offset        = {rd_addr[METER_OFFSET_W-1:2], 2'b00};
    meter_rd_hit  = (rd_addr & METER_BLOCK_MASK) == RX_REG_METER_BASE;
    meter_rd_data = '0;
    if (meter_rd_hit) begin
      unique case (offset)
        METER_POWER_LO[METER_OFFSET_W-1:0]: meter_rd_data = i_meter[ant].power[31:0];
        METER_POWER_HI[METER_OFFSET_W-1:0]: meter_rd_data = word_t'(i_meter[ant].power[47:32]);
        METER_PEAK[METER_OFFSET_W-1:0]:     meter_rd_data = i_meter[ant].peak;
        default:                            meter_rd_data = i_meter[ant].clip;
      endcase
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_req_r <= 1'b0;
      relock_r     <= 1'b0;
      advance_r    <= '0;
      sfn_init_r   <= '0;
      tdd_r        <= CFG_RESET.tdd_pattern;
      uppts_r      <= '0;
      meter_log2_r <= CFG_RESET.meter_log2;
      clip_level_r <= CFG_RESET.clip_level;
      clr_peak_r   <= '0;
      clr_clip_r   <= '0;
      locked_r     <= 1'b0;
      frame_r      <= CFG_RESET;
    end else begin
      commit_req_r <= commit_req_nxt;
      relock_r     <= relock_nxt;
      advance_r    <= advance_nxt;
      sfn_init_r   <= sfn_init_nxt;
      tdd_r        <= tdd_nxt;
      uppts_r      <= uppts_nxt;
      meter_log2_r <= meter_log2_nxt;
      clip_level_r <= clip_level_nxt;
      clr_peak_r   <= clr_peak_nxt;
      clr_clip_r   <= clr_clip_nxt;
      locked_r     <= i_locked;
      if (i_commit) begin
        frame_r <= frame_of(shadow);
      end
    end
  end

  // READ AND WRITE MERGE
  // At most one group claims an address, and a group without a hit reads 0.
  always_comb begin
    rd_data = glob_rd_data | meter_rd_data | cnt_rd_data;
    rd_hit  = glob_rd_hit || meter_rd_hit || cnt_rd_hit || (|car_rd_hit) || (|ring_rd_hit);
    for (int unsigned c = 0; c < N_CAR; c++) begin
      rd_data = rd_data | car_rd_data[c];
    end
    for (int unsigned r = 0; r < N_RING; r++) begin
      rd_data = rd_data | ring_rd_data[r];
    end
  end

  assign wr_ok            = glob_wr_ok || meter_wr_ok || cnt_wr_ok || (|car_wr_ok) || (|ring_wr_ok);

  // OUTPUTS
  assign o_cfg            = frame_r;
  assign o_commit_req     = commit_req_r;
  assign o_rx_advance     = advance_r;
  assign o_sfn_init       = sfn_init_r;
  assign o_relock         = relock_r;
  assign o_meter_clr_peak = clr_peak_r;
  assign o_meter_clr_clip = clr_clip_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {glob_rd_hit, meter_rd_hit, cnt_rd_hit, car_rd_hit, ring_rd_hit}
  ));
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {glob_wr_ok, meter_wr_ok, cnt_wr_ok, car_wr_ok, ring_wr_ok}
  ));
  a_banks_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> frame_r == frame_of(shadow));
  a_commit_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && !(wr_fire && wr_addr == RX_REG_CTRL) |=> !commit_req_r);
  a_advance_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance_r <= ADVANCE_LIMIT);
  a_uppts_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uppts_r <= UPPTS_MAX);
`endif

endmodule
