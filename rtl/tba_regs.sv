// AXI4-Lite register file with shadow and frame banks, interrupt status and event counters.
module tba_regs
  import tba_pkg::*;
#(
    parameter int unsigned COUNTER_W = 32
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_axil_awvalid,
    output logic                                          o_axil_awready,
    input  logic      [  AXIL_ADDR_W-1:0]                 i_axil_awaddr,
    // every access is allowed, whatever its protection bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [              2:0]                 i_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          i_axil_wvalid,
    output logic                                          o_axil_wready,
    input  logic      [  AXIL_DATA_W-1:0]                 i_axil_wdata,
    input  logic      [AXIL_DATA_W/8-1:0]                 i_axil_wstrb,
    output logic                                          o_axil_bvalid,
    input  logic                                          i_axil_bready,
    output logic      [              1:0]                 o_axil_bresp,
    input  logic                                          i_axil_arvalid,
    output logic                                          o_axil_arready,
    input  logic      [  AXIL_ADDR_W-1:0]                 i_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [              2:0]                 i_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          o_axil_rvalid,
    input  logic                                          i_axil_rready,
    output logic      [  AXIL_DATA_W-1:0]                 o_axil_rdata,
    output logic      [              1:0]                 o_axil_rresp,
    output cfg_t                                          o_cfg,
    input  logic                                          i_commit,
    output logic                                          o_commit_req,
    output logic      [    ADVANCE_W-1:0]                 o_advance,
    output logic      [  DESC_LEAD_W-1:0]                 o_desc_lead,
    output logic      [              9:0]                 o_sfn_init,
    output logic                                          o_relock,
    output ring_cfg_t [        N_CAR-1:0]                 o_ring_cfg,
    output logic      [        N_CAR-1:0]                 o_ring_en,
    output logic      [        N_CAR-1:0]                 o_ring_abort,
    output logic      [        N_CAR-1:0][RING_IDX_W-1:0] o_ring_tail,
    output logic      [        N_CAR-1:0]                 o_ring_tail_wr,
    input  logic      [        N_CAR-1:0][RING_IDX_W-1:0] i_ring_head,
    input  logic      [        N_CAR-1:0][           1:0] i_ring_state,
    input  logic                                          i_locked,
    input  logic                                          i_flush_busy,
    input  cyc_t                                          i_out_time,
    input  logic      [             13:0]                 i_frame_status,
    input  evt_t      [    N_EVT_SRC-1:0]                 i_evt,
    input  meter_t    [        N_ANT-1:0]                 i_meter,
    output logic      [        N_ANT-1:0]                 o_meter_clr_peak,
    output logic      [        N_ANT-1:0]                 o_meter_clr_clip,
    output logic                                          o_irq
);

  // CONSTANTS
  localparam int unsigned DATA_W = AXIL_DATA_W;
  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned INC_W = $clog2(N_EVT_SRC + 1);
  localparam logic [ADVANCE_W-1:0] ADVANCE_LIMIT = ADVANCE_W'(ADVANCE_MAX);
  localparam logic [COUNTER_W-1:0] COUNT_MAX = '1;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [N_SUBFRAME-1:0][1:0] tdd_t;

  // Reset value of both banks
  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg               = '0;
    cfg.dwpts_norm    = 15'd6592;
    cfg.dwpts_ext     = 15'd7680;
    cfg.cfr_bypass    = 2'b11;
    cfg.cfr_thresh[0] = 16'h7FFF;
    cfg.cfr_thresh[1] = 16'h7FFF;
    cfg.cfr_pulse_len = 7'd1;
    cfg.meter_log2    = 5'd10;
    cfg.clip_level    = 16'h7FFF;
    for (int unsigned c = 0; c < N_CAR; c++) begin
      cfg.n_rb[c]      = RB_W'(MAX_RB);
      cfg.fft_shift[c] = FFT_SHIFT_DEFAULT;
    end
    for (int unsigned s = 0; s < N_STREAM; s++) begin
      cfg.gain[s] = 16'h8000;
    end
    return cfg;
  endfunction

  function automatic word_t merge(word_t old, word_t data, logic [STRB_W-1:0] strb);
    word_t result;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // Address of a carrier, ring or meter register
  function automatic addr_t car_addr(addr_t c, addr_t offset);
    return REG_CAR_BASE + c * REG_CAR_STRIDE + offset;
  endfunction

  function automatic addr_t ring_addr(addr_t c, addr_t offset);
    return REG_RING_BASE + c * REG_RING_STRIDE + offset;
  endfunction

  function automatic addr_t meter_addr(addr_t a, addr_t offset);
    return REG_METER_BASE + a * addr_t'(16) + offset;
  endfunction

  // WRITE CHANNELS
  logic awready_r;
  logic wready_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic aw_held_r;
  logic w_held_r;
  addr_t aw_addr_r;
  word_t w_data_r;
  logic [STRB_W-1:0] w_strb_r;
  logic aw_hs;
  logic w_hs;
  logic aw_have;
  logic w_have;
  logic wr_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t wr_addr;  // bits [1:0] ignored, every access is a whole word
  /* verilator lint_on UNUSEDSIGNAL */
  word_t wr_data;
  logic [STRB_W-1:0] wr_strb;
  logic aw_held_nxt;
  logic w_held_nxt;
  logic bvalid_nxt;
  logic wr_ok;

  // READ CHANNELS
  logic arready_r;
  logic rd_s1_r;
  logic rd_s2_r;
  logic rvalid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t rd_addr_r;  // bits [1:0] ignored
  /* verilator lint_on UNUSEDSIGNAL */
  word_t rdata_r;
  logic [1:0] rresp_r;
  logic ar_hs;
  logic rd_busy_nxt;

  // REGISTER STATE
  cfg_t shadow_r;
  cfg_t shadow_nxt;
  cfg_t frame_r;
  logic commit_req_r;
  logic commit_req_nxt;
  logic relock_r;
  logic relock_nxt;
  logic [N_IRQ-1:0] irq_status_r;
  logic [N_IRQ-1:0] irq_status_nxt;
  logic [N_IRQ-1:0] irq_enable_r;
  logic [N_IRQ-1:0] irq_enable_nxt;
  logic [N_IRQ-1:0] irq_set;
  logic irq_r;
  logic [ADVANCE_W-1:0] advance_r;
  logic [ADVANCE_W-1:0] advance_nxt;
  logic [DESC_LEAD_W-1:0] desc_lead_r;
  logic [DESC_LEAD_W-1:0] desc_lead_nxt;
  logic [9:0] sfn_init_r;
  logic [9:0] sfn_init_nxt;

  logic [N_CAR-1:0][31:0] ring_lo_r;  // bits [5:0] unused
  logic [N_CAR-1:0][31:0] ring_lo_nxt;
  logic [N_CAR-1:0][7:0] ring_hi_r;
  logic [N_CAR-1:0][7:0] ring_hi_nxt;
  logic [N_CAR-1:0][RING_IDX_W:0] ring_size_r;
  logic [N_CAR-1:0][RING_IDX_W:0] ring_size_nxt;
  logic [N_CAR-1:0][RING_IDX_W-1:0] ring_tail_r;
  logic [N_CAR-1:0][RING_IDX_W-1:0] ring_tail_nxt;
  logic [N_CAR-1:0] ring_en_r;
  logic [N_CAR-1:0] ring_en_nxt;
  logic [N_CAR-1:0] ring_abort_r;
  logic [N_CAR-1:0] ring_abort_nxt;
  logic [N_CAR-1:0] tail_wr_r;
  logic [N_CAR-1:0] tail_wr_nxt;
  logic [N_CAR-1:0][1:0] ring_state_r;

  logic [N_ANT-1:0] clr_peak_r;
  logic [N_ANT-1:0] clr_peak_nxt;
  logic [N_ANT-1:0] clr_clip_r;
  logic [N_ANT-1:0] clr_clip_nxt;
  logic locked_r;

  // EVENT COUNTERS
  logic [N_EVT-1:0][INC_W-1:0] inc_r;
  logic [N_EVT-1:0] evt_any_r;
  logic [N_EVT-1:0][COUNTER_W-1:0] count_r;
  logic [N_EVT-1:0] count_clr;

  // AXI WRITE HANDSHAKE
  // A write takes effect at the clock edge that completes the later of its
  // AW and W handshakes, so the register and BVALID change in the same cycle.
  assign aw_hs       = i_axil_awvalid && o_axil_awready;
  assign w_hs        = i_axil_wvalid && o_axil_wready;
  assign aw_have     = aw_held_r || aw_hs;
  assign w_have      = w_held_r || w_hs;
  assign wr_fire     = aw_have && w_have;
  assign wr_addr     = aw_held_r ? aw_addr_r : i_axil_awaddr;
  assign wr_data     = w_held_r ? w_data_r : i_axil_wdata;
  assign wr_strb     = w_held_r ? w_strb_r : i_axil_wstrb;
  assign aw_held_nxt = aw_have && !wr_fire;
  assign w_held_nxt  = w_have && !wr_fire;
  assign bvalid_nxt  = wr_fire || (bvalid_r && !i_axil_bready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= AXI_RESP_OKAY;
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
    end else begin
      awready_r <= !aw_held_nxt && !bvalid_nxt;
      wready_r  <= !w_held_nxt && !bvalid_nxt;
      bvalid_r  <= bvalid_nxt;
      aw_held_r <= aw_held_nxt;
      w_held_r  <= w_held_nxt;
      if (wr_fire) begin
        bresp_r <= wr_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_hs) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // Ready and response valid are held low while the block is in reset
  assign o_axil_awready = awready_r && i_rst_n;
  assign o_axil_wready  = wready_r && i_rst_n;
  assign o_axil_bvalid  = bvalid_r && i_rst_n;
  assign o_axil_bresp   = bresp_r;

  // REGISTER WRITES
  always_comb begin
    addr_t addr;
    word_t data;
    logic cmd;  // write-one command bit 0, its byte strobed
    logic [ADVANCE_W-1:0] advance_wr;
    /* verilator lint_off UNUSEDSIGNAL */
    word_t merged_ant;  // unused bits of packed fields
    word_t merged_car;
    /* verilator lint_on UNUSEDSIGNAL */

    addr           = {wr_addr[AXIL_ADDR_W-1:2], 2'b00};
    data           = wr_data;
    cmd            = wr_strb[0] && wr_data[0];
    wr_ok          = 1'b0;
    shadow_nxt     = shadow_r;
    commit_req_nxt = commit_req_r;
    relock_nxt     = 1'b0;
    irq_enable_nxt = irq_enable_r;
    advance_nxt    = advance_r;
    desc_lead_nxt  = desc_lead_r;
    sfn_init_nxt   = sfn_init_r;
    ring_lo_nxt    = ring_lo_r;
    ring_hi_nxt    = ring_hi_r;
    ring_size_nxt  = ring_size_r;
    ring_tail_nxt  = ring_tail_r;
    ring_en_nxt    = ring_en_r;
    ring_abort_nxt = '0;
    tail_wr_nxt    = '0;
    clr_peak_nxt   = '0;
    clr_clip_nxt   = '0;
    count_clr      = '0;
    irq_status_nxt = irq_status_r;
    merged_ant     = '0;
    merged_car     = '0;
    advance_wr     = ADVANCE_W'(merge(word_t'(advance_r), data, wr_strb));

    if (wr_fire) begin
      // Global registers
      case (addr)
        REG_CTRL: begin
          wr_ok = 1'b1;
          if (cmd) begin
            commit_req_nxt = 1'b1;
          end
          relock_nxt = wr_strb[0] && data[1];
        end
        REG_IRQ_STATUS: begin
          wr_ok = 1'b1;
          irq_status_nxt = irq_status_r & ~(data[N_IRQ-1:0] & N_IRQ'(merge('0, '1, wr_strb)));
        end
        REG_IRQ_ENABLE: begin
          wr_ok          = 1'b1;
          irq_enable_nxt = N_IRQ'(merge(word_t'(irq_enable_r), data, wr_strb));
        end
        REG_ADVANCE: begin
          wr_ok       = 1'b1;
          advance_nxt = (advance_wr > ADVANCE_LIMIT) ? ADVANCE_LIMIT : advance_wr;
        end
        REG_DESC_LEAD: begin
          wr_ok         = 1'b1;
          desc_lead_nxt = DESC_LEAD_W'(merge(word_t'(desc_lead_r), data, wr_strb));
        end
        REG_SFN_INIT: begin
          wr_ok        = 1'b1;
          sfn_init_nxt = 10'(merge(word_t'(sfn_init_r), data, wr_strb));
        end
        REG_TDD_PATTERN: begin
          wr_ok                  = 1'b1;
          shadow_nxt.tdd_pattern = tdd_t'(merge(word_t'(shadow_r.tdd_pattern), data, wr_strb));
        end
        REG_DWPTS_NORM: begin
          wr_ok                 = 1'b1;
          shadow_nxt.dwpts_norm = 15'(merge(word_t'(shadow_r.dwpts_norm), data, wr_strb));
        end
        REG_DWPTS_EXT: begin
          wr_ok                = 1'b1;
          shadow_nxt.dwpts_ext = 15'(merge(word_t'(shadow_r.dwpts_ext), data, wr_strb));
        end
        REG_CFR_CTRL: begin
          wr_ok                 = 1'b1;
          shadow_nxt.cfr_bypass = 2'(merge(word_t'(shadow_r.cfr_bypass), data, wr_strb));
        end
        REG_CFR_THRESH0: begin
          wr_ok                    = 1'b1;
          shadow_nxt.cfr_thresh[0] = 16'(merge(word_t'(shadow_r.cfr_thresh[0]), data, wr_strb));
        end
        REG_CFR_THRESH1: begin
          wr_ok                    = 1'b1;
          shadow_nxt.cfr_thresh[1] = 16'(merge(word_t'(shadow_r.cfr_thresh[1]), data, wr_strb));
        end
        REG_CFR_PULSE_LEN: begin
          wr_ok                    = 1'b1;
          shadow_nxt.cfr_pulse_len = 7'(merge(word_t'(shadow_r.cfr_pulse_len), data, wr_strb));
        end
        REG_METER_CTRL: begin
          wr_ok                 = 1'b1;
          shadow_nxt.meter_log2 = 5'(merge(word_t'(shadow_r.meter_log2), data, wr_strb));
        end
        REG_ANT_DELAY: begin
          wr_ok      = 1'b1;
          merged_ant = merge(ant_delay_word(shadow_r.ant_delay), data, wr_strb);
          for (int unsigned a = 0; a < N_ANT; a++) begin
            shadow_nxt.ant_delay[a] = merged_ant[8*a+:6];
          end
        end
        REG_CLIP_LEVEL: begin
          wr_ok                 = 1'b1;
          shadow_nxt.clip_level = 16'(merge(word_t'(shadow_r.clip_level), data, wr_strb));
        end
        default: begin
        end
      endcase

      // Carrier registers
      for (int unsigned c = 0; c < N_CAR; c++) begin
        if (addr == car_addr(addr_t'(c), CAR_CTRL)) begin
          wr_ok = 1'b1;
          merged_car = merge(car_ctrl_word(shadow_r.car_en[c], shadow_r.n_rb[c]), data, wr_strb);
          shadow_nxt.car_en[c] = merged_car[0];
          shadow_nxt.n_rb[c] = merged_car[8+:RB_W];
        end
        if (addr == car_addr(addr_t'(c), CAR_CP_MASK)) begin
          wr_ok = 1'b1;
          shadow_nxt.cp_ext_mask[c] =
              N_SUBFRAME'(merge(word_t'(shadow_r.cp_ext_mask[c]), data, wr_strb));
        end
        if (addr == car_addr(addr_t'(c), CAR_FFT_SHIFT)) begin
          wr_ok                   = 1'b1;
          shadow_nxt.fft_shift[c] = 11'(merge(word_t'(shadow_r.fft_shift[c]), data, wr_strb));
        end
        if (addr == car_addr(addr_t'(c), CAR_WIN_LEN)) begin
          wr_ok                 = 1'b1;
          shadow_nxt.win_len[c] = 7'(merge(word_t'(shadow_r.win_len[c]), data, wr_strb));
        end
        if (addr == car_addr(addr_t'(c), CAR_NCO_FREQ)) begin
          wr_ok                  = 1'b1;
          shadow_nxt.nco_freq[c] = merge(shadow_r.nco_freq[c], data, wr_strb);
        end
        for (int unsigned a = 0; a < N_ANT; a++) begin
          if (addr == car_addr(addr_t'(c), CAR_GAIN0 + addr_t'(4 * a))) begin
            wr_ok                  = 1'b1;
            shadow_nxt.gain[2*a+c] = 16'(merge(word_t'(shadow_r.gain[2*a+c]), data, wr_strb));
          end
        end
      end

      // Window and pulse tables
      for (int unsigned c = 0; c < N_CAR; c++) begin
        if (addr[AXIL_ADDR_W-1:8] == (REG_WIN_BASE[AXIL_ADDR_W-1:8] + (AXIL_ADDR_W - 8)'(c))) begin
          wr_ok = 1'b1;
          shadow_nxt.win_coef[c][addr[7:2]] =
              16'(merge(word_t'(shadow_r.win_coef[c][addr[7:2]]), data, wr_strb));
        end
      end
      if (addr[AXIL_ADDR_W-1:8] == REG_PULSE_BASE[AXIL_ADDR_W-1:8]) begin
        wr_ok = 1'b1;
        shadow_nxt.pulse[addr[7:2]] = merge(shadow_r.pulse[addr[7:2]], data, wr_strb);
      end

      // Rings
      for (int unsigned c = 0; c < N_CAR; c++) begin
        if (addr == ring_addr(addr_t'(c), RING_BASE_LO)) begin
          wr_ok          = 1'b1;
          ring_lo_nxt[c] = merge(ring_lo_r[c], data, wr_strb) & 32'hFFFF_FFC0;
        end
        if (addr == ring_addr(addr_t'(c), RING_BASE_HI)) begin
          wr_ok          = 1'b1;
          ring_hi_nxt[c] = 8'(merge(word_t'(ring_hi_r[c]), data, wr_strb));
        end
        if (addr == ring_addr(addr_t'(c), RING_SIZE)) begin
          wr_ok            = 1'b1;
          ring_size_nxt[c] = (RING_IDX_W + 1)'(merge(word_t'(ring_size_r[c]), data, wr_strb));
        end
        if (addr == ring_addr(addr_t'(c), RING_TAIL)) begin
          wr_ok            = 1'b1;
          ring_tail_nxt[c] = RING_IDX_W'(merge(word_t'(ring_tail_r[c]), data, wr_strb));
          tail_wr_nxt[c]   = |wr_strb[1:0];
        end
        if (addr == ring_addr(addr_t'(c), RING_CTRL)) begin
          wr_ok = 1'b1;
          if (wr_strb[0]) begin
            ring_en_nxt[c]    = data[0];
            ring_abort_nxt[c] = data[1];
          end
        end
      end

      // Counters
      for (int unsigned e = 0; e < N_EVT; e++) begin
        if (addr == REG_CNT_BASE + addr_t'(4 * e)) begin
          wr_ok        = 1'b1;
          count_clr[e] = cmd;
        end
      end

      // Meter clears
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (addr == meter_addr(addr_t'(a), METER_PEAK)) begin
          wr_ok           = 1'b1;
          clr_peak_nxt[a] = cmd;
        end
        if (addr == meter_addr(addr_t'(a), METER_CLIP)) begin
          wr_ok           = 1'b1;
          clr_clip_nxt[a] = cmd;
        end
      end
    end

    // Hardware sets win over software clears
    irq_status_nxt = irq_status_nxt | irq_set;
    if (i_commit) begin
      commit_req_nxt = wr_fire && (addr == REG_CTRL) && cmd;
    end
  end

  function automatic word_t ant_delay_word(logic [N_ANT-1:0][5:0] delay);
    word_t word;
    word = '0;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      word[8*a+:6] = delay[a];
    end
    return word;
  endfunction

  function automatic word_t car_ctrl_word(logic en, logic [RB_W-1:0] n_rb);
    word_t word;
    word          = '0;
    word[0]       = en;
    word[8+:RB_W] = n_rb;
    return word;
  endfunction

  // INTERRUPT SOURCES
  always_comb begin
    irq_set                 = '0;
    irq_set[N_EVT-1:0]      = evt_any_r;
    irq_set[IRQ_COMMIT]     = i_commit;
    irq_set[IRQ_LOCKED]     = i_locked && !locked_r;
    irq_set[IRQ_RING0_IDLE] = (ring_state_r[0] == RING_ABORTING) && (i_ring_state[0] == RING_IDLE);
    irq_set[IRQ_RING1_IDLE] = (ring_state_r[1] == RING_ABORTING) && (i_ring_state[1] == RING_IDLE);
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r     <= cfg_reset();
      frame_r      <= cfg_reset();
      commit_req_r <= 1'b0;
      relock_r     <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
      advance_r    <= '0;
      desc_lead_r  <= DESC_LEAD_W'(DESC_LEAD_DEFAULT);
      sfn_init_r   <= '0;
      ring_lo_r    <= '0;
      ring_hi_r    <= '0;
      ring_size_r  <= '0;
      ring_tail_r  <= '0;
      ring_en_r    <= '0;
      ring_abort_r <= '0;
      tail_wr_r    <= '0;
      ring_state_r <= '0;
      clr_peak_r   <= '0;
      clr_clip_r   <= '0;
      locked_r     <= 1'b0;
    end else begin
      shadow_r <= shadow_nxt;
      if (i_commit) begin
        frame_r <= shadow_r;
      end
      commit_req_r <= commit_req_nxt;
      relock_r     <= relock_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_r & irq_enable_r);
      advance_r    <= advance_nxt;
      desc_lead_r  <= desc_lead_nxt;
      sfn_init_r   <= sfn_init_nxt;
      ring_lo_r    <= ring_lo_nxt;
      ring_hi_r    <= ring_hi_nxt;
      ring_size_r  <= ring_size_nxt;
      ring_tail_r  <= ring_tail_nxt;
      ring_en_r    <= ring_en_nxt;
      ring_abort_r <= ring_abort_nxt;
      tail_wr_r    <= tail_wr_nxt;
      ring_state_r <= i_ring_state;
      clr_peak_r   <= clr_peak_nxt;
      clr_clip_r   <= clr_clip_nxt;
      locked_r     <= i_locked;
    end
  end

  // EVENT COUNTERS
  // Sources are summed in one stage and accumulated in the next, so an
  // event in cycle n shows in the counter from cycle n + 2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r     <= '0;
      evt_any_r <= '0;
      count_r   <= '0;
    end else begin
      for (int unsigned e = 0; e < N_EVT; e++) begin
        logic [  INC_W-1:0] sum;
        logic               any;
        logic [COUNTER_W:0] total;
        sum = '0;
        any = 1'b0;
        for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
          sum = sum + INC_W'(i_evt[s][e]);
          any = any | i_evt[s][e];
        end
        inc_r[e]     <= sum;
        evt_any_r[e] <= any;

        total = {1'b0, count_r[e]} + (COUNTER_W + 1)'(inc_r[e]);
        if (count_clr[e]) begin
          count_r[e] <= COUNTER_W'(inc_r[e]);
        end else if (total[COUNTER_W]) begin
          count_r[e] <= COUNT_MAX;
        end else begin
          count_r[e] <= total[COUNTER_W-1:0];
        end
      end
    end
  end

  // AXI READ
  // Three cycles from AR to R: group multiplexers, then the group select.
  assign ar_hs       = i_axil_arvalid && o_axil_arready;
  assign rd_busy_nxt = ar_hs || rd_s1_r || rd_s2_r || (rvalid_r && !i_axil_rready);

  word_t grp_misc;
  logic  hit_misc;
  word_t grp_table;
  logic  hit_table;
  word_t grp_count;
  logic  hit_count;
  word_t grp_meter;
  logic  hit_meter;
  word_t grp_data_r;
  logic  grp_hit_r;

  always_comb begin
    addr_t addr;
    addr     = {rd_addr_r[AXIL_ADDR_W-1:2], 2'b00};
    grp_misc = '0;
    hit_misc = 1'b1;
    case (addr)
      REG_ID:            grp_misc = BLOCK_ID;
      REG_VERSION:       grp_misc = BLOCK_VERSION;
      REG_CTRL:          grp_misc = word_t'(commit_req_r);
      REG_STATUS:        grp_misc = word_t'({i_flush_busy, commit_req_r, i_locked});
      REG_IRQ_STATUS:    grp_misc = word_t'(irq_status_r);
      REG_IRQ_ENABLE:    grp_misc = word_t'(irq_enable_r);
      REG_ADVANCE:       grp_misc = word_t'(advance_r);
      REG_DESC_LEAD:     grp_misc = word_t'(desc_lead_r);
      REG_SFN_INIT:      grp_misc = word_t'(sfn_init_r);
      REG_TIME:          grp_misc = i_out_time;
      REG_FRAME_STATUS:  grp_misc = word_t'(i_frame_status);
      REG_TDD_PATTERN:   grp_misc = word_t'(shadow_r.tdd_pattern);
      REG_DWPTS_NORM:    grp_misc = word_t'(shadow_r.dwpts_norm);
      REG_DWPTS_EXT:     grp_misc = word_t'(shadow_r.dwpts_ext);
      REG_CFR_CTRL:      grp_misc = word_t'(shadow_r.cfr_bypass);
      REG_CFR_THRESH0:   grp_misc = word_t'(shadow_r.cfr_thresh[0]);
      REG_CFR_THRESH1:   grp_misc = word_t'(shadow_r.cfr_thresh[1]);
      REG_CFR_PULSE_LEN: grp_misc = word_t'(shadow_r.cfr_pulse_len);
      REG_METER_CTRL:    grp_misc = word_t'(shadow_r.meter_log2);
      REG_ANT_DELAY:     grp_misc = ant_delay_word(shadow_r.ant_delay);
      REG_CLIP_LEVEL:    grp_misc = word_t'(shadow_r.clip_level);
      default:           hit_misc = 1'b0;
    endcase

    for (int unsigned c = 0; c < N_CAR; c++) begin
      if (addr == car_addr(addr_t'(c), CAR_CTRL)) begin
        grp_misc = car_ctrl_word(shadow_r.car_en[c], shadow_r.n_rb[c]);
        hit_misc = 1'b1;
      end
      if (addr == car_addr(addr_t'(c), CAR_CP_MASK)) begin
        grp_misc = word_t'(shadow_r.cp_ext_mask[c]);
        hit_misc = 1'b1;
      end
      if (addr == car_addr(addr_t'(c), CAR_FFT_SHIFT)) begin
        grp_misc = word_t'(shadow_r.fft_shift[c]);
        hit_misc = 1'b1;
      end
      if (addr == car_addr(addr_t'(c), CAR_WIN_LEN)) begin
        grp_misc = word_t'(shadow_r.win_len[c]);
        hit_misc = 1'b1;
      end
      if (addr == car_addr(addr_t'(c), CAR_NCO_FREQ)) begin
        grp_misc = shadow_r.nco_freq[c];
        hit_misc = 1'b1;
      end
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (addr == car_addr(addr_t'(c), CAR_GAIN0 + addr_t'(4 * a))) begin
          grp_misc = word_t'(shadow_r.gain[2*a+c]);
          hit_misc = 1'b1;
        end
      end
      if (addr == ring_addr(addr_t'(c), RING_BASE_LO)) begin
        grp_misc = ring_lo_r[c];
        hit_misc = 1'b1;
      end
      if (addr == ring_addr(addr_t'(c), RING_BASE_HI)) begin
        grp_misc = word_t'(ring_hi_r[c]);
        hit_misc = 1'b1;
      end
      if (addr == ring_addr(addr_t'(c), RING_SIZE)) begin
        grp_misc = word_t'(ring_size_r[c]);
        hit_misc = 1'b1;
      end
      if (addr == ring_addr(addr_t'(c), RING_HEAD)) begin
        grp_misc = word_t'(i_ring_head[c]);
        hit_misc = 1'b1;
      end
      if (addr == ring_addr(addr_t'(c), RING_TAIL)) begin
        grp_misc = word_t'(ring_tail_r[c]);
        hit_misc = 1'b1;
      end
      if (addr == ring_addr(addr_t'(c), RING_CTRL)) begin
        grp_misc = word_t'(ring_en_r[c]);
        hit_misc = 1'b1;
      end
      if (addr == ring_addr(addr_t'(c), RING_STATUS)) begin
        grp_misc = word_t'(i_ring_state[c]);
        hit_misc = 1'b1;
      end
    end
  end

  always_comb begin
    addr_t addr;
    addr      = {rd_addr_r[AXIL_ADDR_W-1:2], 2'b00};
    grp_table = '0;
    hit_table = 1'b0;
    for (int unsigned c = 0; c < N_CAR; c++) begin
      if (addr[AXIL_ADDR_W-1:8] == (REG_WIN_BASE[AXIL_ADDR_W-1:8] + (AXIL_ADDR_W - 8)'(c))) begin
        grp_table = word_t'(shadow_r.win_coef[c][addr[7:2]]);
        hit_table = 1'b1;
      end
    end
    if (addr[AXIL_ADDR_W-1:8] == REG_PULSE_BASE[AXIL_ADDR_W-1:8]) begin
      grp_table = shadow_r.pulse[addr[7:2]];
      hit_table = 1'b1;
    end

    grp_count = '0;
    hit_count = 1'b0;
    for (int unsigned e = 0; e < N_EVT; e++) begin
      if (addr == REG_CNT_BASE + addr_t'(4 * e)) begin
        grp_count = word_t'(count_r[e]);
        hit_count = 1'b1;
      end
    end

    grp_meter = '0;
    hit_meter = 1'b0;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (addr == meter_addr(addr_t'(a), METER_POWER_LO)) begin
        grp_meter = i_meter[a].power[31:0];
        hit_meter = 1'b1;
      end
      if (addr == meter_addr(addr_t'(a), METER_POWER_HI)) begin
        grp_meter = word_t'(i_meter[a].power[47:32]);
        hit_meter = 1'b1;
      end
      if (addr == meter_addr(addr_t'(a), METER_PEAK)) begin
        grp_meter = i_meter[a].peak;
        hit_meter = 1'b1;
      end
      if (addr == meter_addr(addr_t'(a), METER_CLIP)) begin
        grp_meter = i_meter[a].clip;
        hit_meter = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arready_r <= 1'b0;
      rd_s1_r   <= 1'b0;
      rd_s2_r   <= 1'b0;
      rvalid_r  <= 1'b0;
    end else begin
      arready_r <= !rd_busy_nxt;
      rd_s1_r   <= ar_hs;
      rd_s2_r   <= rd_s1_r;
      rvalid_r  <= rd_s2_r || (rvalid_r && !i_axil_rready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hs) begin
      rd_addr_r <= i_axil_araddr;
    end
    if (rd_s1_r) begin
      grp_data_r <= (hit_misc ? grp_misc : '0) | (hit_table ? grp_table : '0) |
                    (hit_count ? grp_count : '0) | (hit_meter ? grp_meter : '0);
      grp_hit_r <= hit_misc || hit_table || hit_count || hit_meter;
    end
    if (rd_s2_r) begin
      rdata_r <= grp_hit_r ? grp_data_r : '0;
      rresp_r <= grp_hit_r ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  assign o_axil_arready   = arready_r && i_rst_n;
  assign o_axil_rvalid    = rvalid_r && i_rst_n;
  assign o_axil_rdata     = rdata_r;
  assign o_axil_rresp     = rresp_r;

  // OUTPUTS
  assign o_cfg            = frame_r;
  assign o_commit_req     = commit_req_r;
  assign o_advance        = advance_r;
  assign o_desc_lead      = desc_lead_r;
  assign o_sfn_init       = sfn_init_r;
  assign o_relock         = relock_r;
  assign o_ring_en        = ring_en_r;
  assign o_ring_abort     = ring_abort_r;
  assign o_ring_tail      = ring_tail_r;
  assign o_ring_tail_wr   = tail_wr_r;
  assign o_meter_clr_peak = clr_peak_r;
  assign o_meter_clr_clip = clr_clip_r;
  assign o_irq            = irq_r;

  for (genvar c = 0; c < N_CAR; c++) begin : g_ring_cfg
    assign o_ring_cfg[c].base = {ring_hi_r[c], ring_lo_r[c]};
    assign o_ring_cfg[c].size = ring_size_r[c];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_held_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid_r |-> !aw_held_r && !w_held_r);
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_s1_r || rd_s2_r || rvalid_r) |-> !o_axil_arready);
  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({rd_s1_r, rd_s2_r, rvalid_r}));
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid);
  a_ring_lo_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_lo_r[0][5:0] == '0 && ring_lo_r[1][5:0] == '0);
  a_advance_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance_r <= ADVANCE_LIMIT);
`endif

endmodule
