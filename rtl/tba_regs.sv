// AXI4-Lite register file with shadow and frame banks, commands and the table load.
module tba_regs
  import tba_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter int unsigned COUNTER_W = 32,
    parameter logic [7:0] INGRESS_ID = 8'h31
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_axil_awvalid,
    output logic                        o_axil_awready,
    input  logic    [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic    [              2:0] i_axil_awprot,
    input  logic                        i_axil_wvalid,
    output logic                        o_axil_wready,
    input  logic    [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic    [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                        o_axil_bvalid,
    input  logic                        i_axil_bready,
    output logic    [              1:0] o_axil_bresp,
    input  logic                        i_axil_arvalid,
    output logic                        o_axil_arready,
    input  logic    [  AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic    [              2:0] i_axil_arprot,
    output logic                        o_axil_rvalid,
    input  logic                        i_axil_rready,
    output logic    [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic    [              1:0] o_axil_rresp,
    output cfg_t                        o_cfg,
    output tbl_wr_t                     o_tbl_wr,
    input  logic                        i_commit,
    output logic                        o_commit_req,
    output logic    [    ADVANCE_W-1:0] o_advance,
    output logic    [  DESC_LEAD_W-1:0] o_desc_lead,
    output logic    [              9:0] o_sfn_init,
    output logic                        o_relock,
    output logic                        o_page_wr_fire,
    output addr_t                       o_page_wr_addr,
    output word_t                       o_page_wr_data,
    output strb_t                       o_page_wr_strb,
    input  logic                        i_page_wr_ok,
    output addr_t                       o_page_rd_addr,
    input  word_t                       i_page_rd_data,
    input  logic                        i_page_rd_hit,
    input  logic    [              1:0] i_page_irq,
    input  logic                        i_locked,
    input  logic                        i_flush_busy,
    input  cyc_t                        i_out_time,
    input  logic    [             13:0] i_frame_status,
    input  evt_t    [    N_EVT_SRC-1:0] i_evt,
    input  meter_t  [        N_ANT-1:0] i_meter,
    output logic    [        N_ANT-1:0] o_meter_clr_peak,
    output logic    [        N_ANT-1:0] o_meter_clr_clip,
    output logic                        o_irq
);

  // CONSTANTS
  localparam logic [ADVANCE_W-1:0] ADVANCE_LIMIT = ADVANCE_W'(ADVANCE_MAX);
  localparam word_t ID_WORD = {BLOCK_ID[31:8], INGRESS_ID};

  // Ingress page, 0x100 to 0x17F, decoded by the ingress unit
  localparam addr_t PAGE_BASE = 12'h100;
  localparam addr_t PAGE_BLOCK = ~addr_t'(8'h7F);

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

  // WRITE AND READ PORTS
  logic wr_fire;
  addr_t wr_addr;
  word_t wr_data;
  strb_t wr_strb;
  logic wr_hold;
  logic wr_ok;
  logic core_wr_ok;
  logic cnt_wr_ok;
  logic tbl_wr_ok;
  logic page_wr_sel;
  logic page_wr_ok;
  addr_t rd_addr;
  word_t cnt_rd_data;
  logic cnt_rd_hit;
  word_t tbl_rd_data;
  logic tbl_rd_hit;
  logic page_rd_sel;
  logic page_rd_hit;

  // REGISTER STATE
  cfg_t shadow_r;
  cfg_t shadow_nxt;
  cfg_t frame_r;
  logic commit_req_r;
  logic commit_req_nxt;
  logic relock_r;
  logic relock_nxt;
  logic [ADVANCE_W-1:0] advance_r;
  logic [ADVANCE_W-1:0] advance_nxt;
  logic [DESC_LEAD_W-1:0] desc_lead_r;
  logic [DESC_LEAD_W-1:0] desc_lead_nxt;
  logic [9:0] sfn_init_r;
  logic [9:0] sfn_init_nxt;

  logic [N_ANT-1:0] clr_peak_r;
  logic [N_ANT-1:0] clr_peak_nxt;
  logic [N_ANT-1:0] clr_clip_r;
  logic [N_ANT-1:0] clr_clip_nxt;

  // READ GROUPS
  word_t rd_data;
  logic rd_hit;
  word_t grp_misc;
  logic hit_misc;
  word_t grp_meter;
  logic hit_meter;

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
      .i_wr_hold     (wr_hold),
      .i_wr_ok       (wr_ok),
      .o_rd_addr     (rd_addr),
      .i_rd_data     (rd_data),
      .i_rd_hit      (rd_hit)
  );

  // COUNTERS AND INTERRUPT
  tba_regs_cnt #(
      .COUNTER_W(COUNTER_W)
  ) u_cnt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_fire (wr_fire),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .i_wr_strb (wr_strb),
      .o_wr_ok   (cnt_wr_ok),
      .i_rd_addr (rd_addr),
      .o_rd_data (cnt_rd_data),
      .o_rd_hit  (cnt_rd_hit),
      .i_commit  (i_commit),
      .i_locked  (i_locked),
      .i_page_irq(i_page_irq),
      .i_evt     (i_evt),
      .o_irq     (o_irq)
  );

  // TABLES AND TABLE LOAD
  tba_regs_tbl u_tbl (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_fire(wr_fire),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_strb(wr_strb),
      .o_wr_ok  (tbl_wr_ok),
      .o_wr_hold(wr_hold),
      .i_rd_addr(rd_addr),
      .o_rd_data(tbl_rd_data),
      .o_rd_hit (tbl_rd_hit),
      .i_commit (i_commit),
      .o_tbl_wr (o_tbl_wr)
  );

  // INGRESS PAGE
  assign page_wr_sel    = (wr_addr & PAGE_BLOCK) == PAGE_BASE;
  assign page_wr_ok     = page_wr_sel && i_page_wr_ok;
  assign page_rd_sel    = (rd_addr & PAGE_BLOCK) == PAGE_BASE;
  assign page_rd_hit    = page_rd_sel && i_page_rd_hit;

  assign o_page_wr_fire = wr_fire && page_wr_sel;
  assign o_page_wr_addr = wr_addr;
  assign o_page_wr_data = wr_data;
  assign o_page_wr_strb = wr_strb;
  assign o_page_rd_addr = rd_addr;

  assign wr_ok          = core_wr_ok || cnt_wr_ok || tbl_wr_ok || page_wr_ok;

  // REGISTER WRITES
  always_comb begin
    word_t data;
    logic cmd;  // write-one command bit 0, its byte strobed
    logic [ADVANCE_W-1:0] advance_wr;
    /* verilator lint_off UNUSEDSIGNAL */
    word_t merged_ant;  // unused bits of packed fields
    word_t merged_car;
    /* verilator lint_on UNUSEDSIGNAL */

    data           = wr_data;
    cmd            = wr_strb[0] && wr_data[0];
    core_wr_ok     = 1'b0;
    shadow_nxt     = shadow_r;
    commit_req_nxt = commit_req_r;
    relock_nxt     = 1'b0;
    advance_nxt    = advance_r;
    desc_lead_nxt  = desc_lead_r;
    sfn_init_nxt   = sfn_init_r;
    clr_peak_nxt   = '0;
    clr_clip_nxt   = '0;
    merged_ant     = '0;
    merged_car     = '0;
    advance_wr     = ADVANCE_W'(merge(word_t'(advance_r), data, wr_strb));

    if (wr_fire) begin
      // Global registers
      case (wr_addr)
        REG_CTRL: begin
          core_wr_ok = 1'b1;
          if (cmd) begin
            commit_req_nxt = 1'b1;
          end
          relock_nxt = wr_strb[0] && data[1];
        end
        REG_ADVANCE: begin
          core_wr_ok  = 1'b1;
          advance_nxt = (advance_wr > ADVANCE_LIMIT) ? ADVANCE_LIMIT : advance_wr;
        end
        REG_DESC_LEAD: begin
          core_wr_ok    = 1'b1;
          desc_lead_nxt = DESC_LEAD_W'(merge(word_t'(desc_lead_r), data, wr_strb));
        end
        REG_SFN_INIT: begin
          core_wr_ok   = 1'b1;
          sfn_init_nxt = 10'(merge(word_t'(sfn_init_r), data, wr_strb));
        end
        REG_TDD_PATTERN: begin
          core_wr_ok             = 1'b1;
          shadow_nxt.tdd_pattern = tdd_t'(merge(word_t'(shadow_r.tdd_pattern), data, wr_strb));
        end
        REG_DWPTS_NORM: begin
          core_wr_ok            = 1'b1;
          shadow_nxt.dwpts_norm = 15'(merge(word_t'(shadow_r.dwpts_norm), data, wr_strb));
        end
        REG_DWPTS_EXT: begin
          core_wr_ok           = 1'b1;
          shadow_nxt.dwpts_ext = 15'(merge(word_t'(shadow_r.dwpts_ext), data, wr_strb));
        end
        REG_CFR_CTRL: begin
          core_wr_ok            = 1'b1;
          shadow_nxt.cfr_bypass = 2'(merge(word_t'(shadow_r.cfr_bypass), data, wr_strb));
        end
        REG_CFR_THRESH0: begin
          core_wr_ok               = 1'b1;
          shadow_nxt.cfr_thresh[0] = 16'(merge(word_t'(shadow_r.cfr_thresh[0]), data, wr_strb));
        end
        REG_CFR_THRESH1: begin
          core_wr_ok               = 1'b1;
          shadow_nxt.cfr_thresh[1] = 16'(merge(word_t'(shadow_r.cfr_thresh[1]), data, wr_strb));
        end
        REG_CFR_PULSE_LEN: begin
          core_wr_ok               = 1'b1;
          shadow_nxt.cfr_pulse_len = 7'(merge(word_t'(shadow_r.cfr_pulse_len), data, wr_strb));
        end
        REG_METER_CTRL: begin
          core_wr_ok            = 1'b1;
          shadow_nxt.meter_log2 = 5'(merge(word_t'(shadow_r.meter_log2), data, wr_strb));
        end
        REG_ANT_DELAY: begin
          core_wr_ok = 1'b1;
          merged_ant = merge(ant_delay_word(shadow_r.ant_delay), data, wr_strb);
          for (int unsigned a = 0; a < N_ANT; a++) begin
            shadow_nxt.ant_delay[a] = merged_ant[8*a+:6];
          end
        end
        REG_CLIP_LEVEL: begin
          core_wr_ok            = 1'b1;
          shadow_nxt.clip_level = 16'(merge(word_t'(shadow_r.clip_level), data, wr_strb));
        end
        default: begin
        end
      endcase

      // Carrier registers
      for (int unsigned c = 0; c < N_CAR; c++) begin
        if (wr_addr == car_addr(addr_t'(c), CAR_CTRL)) begin
          core_wr_ok = 1'b1;
          merged_car = merge(car_ctrl_word(shadow_r.car_en[c], shadow_r.n_rb[c]), data, wr_strb);
          shadow_nxt.car_en[c] = merged_car[0];
          shadow_nxt.n_rb[c] = merged_car[8+:RB_W];
        end
        if (wr_addr == car_addr(addr_t'(c), CAR_CP_MASK)) begin
          core_wr_ok = 1'b1;
          shadow_nxt.cp_ext_mask[c] =
              N_SUBFRAME'(merge(word_t'(shadow_r.cp_ext_mask[c]), data, wr_strb));
        end
        if (wr_addr == car_addr(addr_t'(c), CAR_FFT_SHIFT)) begin
          core_wr_ok              = 1'b1;
          shadow_nxt.fft_shift[c] = 11'(merge(word_t'(shadow_r.fft_shift[c]), data, wr_strb));
        end
        if (wr_addr == car_addr(addr_t'(c), CAR_WIN_LEN)) begin
          core_wr_ok            = 1'b1;
          shadow_nxt.win_len[c] = 7'(merge(word_t'(shadow_r.win_len[c]), data, wr_strb));
        end
        if (wr_addr == car_addr(addr_t'(c), CAR_NCO_FREQ)) begin
          core_wr_ok             = 1'b1;
          shadow_nxt.nco_freq[c] = merge(shadow_r.nco_freq[c], data, wr_strb);
        end
        for (int unsigned a = 0; a < N_ANT; a++) begin
          if (wr_addr == car_addr(addr_t'(c), CAR_GAIN0 + addr_t'(4 * a))) begin
            core_wr_ok             = 1'b1;
            shadow_nxt.gain[2*a+c] = 16'(merge(word_t'(shadow_r.gain[2*a+c]), data, wr_strb));
          end
        end
      end

      // Meter clears
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (wr_addr == meter_addr(addr_t'(a), METER_PEAK)) begin
          core_wr_ok      = 1'b1;
          clr_peak_nxt[a] = cmd;
        end
        if (wr_addr == meter_addr(addr_t'(a), METER_CLIP)) begin
          core_wr_ok      = 1'b1;
          clr_clip_nxt[a] = cmd;
        end
      end
    end

    if (i_commit) begin
      commit_req_nxt = wr_fire && (wr_addr == REG_CTRL) && cmd;
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r     <= cfg_reset();
      frame_r      <= cfg_reset();
      commit_req_r <= 1'b0;
      relock_r     <= 1'b0;
      advance_r    <= '0;
      desc_lead_r  <= DESC_LEAD_W'(DESC_LEAD_DEFAULT);
      sfn_init_r   <= '0;
      clr_peak_r   <= '0;
      clr_clip_r   <= '0;
    end else begin
      shadow_r <= shadow_nxt;
      if (i_commit) begin
        frame_r <= shadow_r;
      end
      commit_req_r <= commit_req_nxt;
      relock_r     <= relock_nxt;
      advance_r    <= advance_nxt;
      desc_lead_r  <= desc_lead_nxt;
      sfn_init_r   <= sfn_init_nxt;
      clr_peak_r   <= clr_peak_nxt;
      clr_clip_r   <= clr_clip_nxt;
    end
  end

  // REGISTER READS
  always_comb begin
    grp_misc = '0;
    hit_misc = 1'b1;
    case (rd_addr)
      REG_ID:            grp_misc = ID_WORD;
      REG_VERSION:       grp_misc = BLOCK_VERSION;
      REG_CTRL:          grp_misc = word_t'(commit_req_r);
      REG_STATUS:        grp_misc = word_t'({i_flush_busy, commit_req_r, i_locked});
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
      if (rd_addr == car_addr(addr_t'(c), CAR_CTRL)) begin
        grp_misc = car_ctrl_word(shadow_r.car_en[c], shadow_r.n_rb[c]);
        hit_misc = 1'b1;
      end
      if (rd_addr == car_addr(addr_t'(c), CAR_CP_MASK)) begin
        grp_misc = word_t'(shadow_r.cp_ext_mask[c]);
        hit_misc = 1'b1;
      end
      if (rd_addr == car_addr(addr_t'(c), CAR_FFT_SHIFT)) begin
        grp_misc = word_t'(shadow_r.fft_shift[c]);
        hit_misc = 1'b1;
      end
      if (rd_addr == car_addr(addr_t'(c), CAR_WIN_LEN)) begin
        grp_misc = word_t'(shadow_r.win_len[c]);
        hit_misc = 1'b1;
      end
      if (rd_addr == car_addr(addr_t'(c), CAR_NCO_FREQ)) begin
        grp_misc = shadow_r.nco_freq[c];
        hit_misc = 1'b1;
      end
      for (int unsigned a = 0; a < N_ANT; a++) begin
        if (rd_addr == car_addr(addr_t'(c), CAR_GAIN0 + addr_t'(4 * a))) begin
          grp_misc = word_t'(shadow_r.gain[2*a+c]);
          hit_misc = 1'b1;
        end
      end
    end
  end

  always_comb begin
    grp_meter = '0;
    hit_meter = 1'b0;
    for (int unsigned a = 0; a < N_ANT; a++) begin
      if (rd_addr == meter_addr(addr_t'(a), METER_POWER_LO)) begin
        grp_meter = i_meter[a].power[31:0];
        hit_meter = 1'b1;
      end
      if (rd_addr == meter_addr(addr_t'(a), METER_POWER_HI)) begin
        grp_meter = word_t'(i_meter[a].power[47:32]);
        hit_meter = 1'b1;
      end
      if (rd_addr == meter_addr(addr_t'(a), METER_PEAK)) begin
        grp_meter = i_meter[a].peak;
        hit_meter = 1'b1;
      end
      if (rd_addr == meter_addr(addr_t'(a), METER_CLIP)) begin
        grp_meter = i_meter[a].clip;
        hit_meter = 1'b1;
      end
    end
  end

  // Groups never hit together and read 0 without a hit
  assign rd_data          = grp_misc | tbl_rd_data | cnt_rd_data | grp_meter | i_page_rd_data;
  assign rd_hit           = hit_misc || tbl_rd_hit || cnt_rd_hit || hit_meter || page_rd_hit;

  // OUTPUTS
  assign o_cfg            = frame_r;
  assign o_commit_req     = commit_req_r;
  assign o_advance        = advance_r;
  assign o_desc_lead      = desc_lead_r;
  assign o_sfn_init       = sfn_init_r;
  assign o_relock         = relock_r;
  assign o_meter_clr_peak = clr_peak_r;
  assign o_meter_clr_clip = clr_clip_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {hit_misc, tbl_rd_hit, cnt_rd_hit, hit_meter, page_rd_hit}
  ));
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {core_wr_ok, tbl_wr_ok, cnt_wr_ok, page_wr_ok}
  ));
  a_commit_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && !(wr_fire && wr_addr == REG_CTRL) |=> !commit_req_r);
  a_page_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_page_rd_hit |-> i_page_rd_data == '0);
  a_page_write_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire && i_page_wr_ok |-> page_wr_sel);
  a_page_read_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_page_rd_hit |-> page_rd_sel);
  a_advance_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance_r <= ADVANCE_LIMIT);
`endif

endmodule
