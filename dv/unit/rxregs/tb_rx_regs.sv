`timescale 1ns / 1ps

module tb_rx_regs;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam int unsigned SMALL_W = 4;  // counter width of the second register file
  localparam logic [31:0] SMALL_MAX = (32'd1 << SMALL_W) - 1;
  localparam logic [31:0] ADVANCE_LIMIT = 32'd4_907_008;
  localparam int unsigned BUS_ERR_BIT = 9;

  // CLOCK AND DUT
  logic                                               clk;
  logic                                               rst_n;
  logic                                               awvalid;
  logic                                               awready;
  logic         [ AXIL_ADDR_W-1:0]                    awaddr;
  logic                                               wvalid;
  logic                                               wready;
  logic         [            31:0]                    wdata;
  logic         [             3:0]                    wstrb;
  logic                                               bvalid;
  logic                                               bready;
  logic         [             1:0]                    bresp;
  logic                                               arvalid;
  logic                                               arready;
  logic         [ AXIL_ADDR_W-1:0]                    araddr;
  logic                                               rvalid;
  logic                                               rready;
  logic         [            31:0]                    rdata;
  logic         [             1:0]                    rresp;
  rx_cfg_t                                            cfg;
  logic                                               commit;
  logic                                               commit_req;
  logic         [RX_ADVANCE_W-1:0]                    advance;
  logic         [             9:0]                    sfn_init;
  logic                                               relock;
  rx_ring_cfg_t [      N_RING-1:0]                    ring_cfg;
  logic         [      N_RING-1:0]                    ring_run;
  logic         [      N_RING-1:0]                    ring_clr;
  logic         [      N_RING-1:0][RX_RING_IDX_W-1:0] ring_cons;
  logic         [      N_RING-1:0][RX_RING_IDX_W-1:0] ring_prod;
  logic         [      N_RING-1:0][              1:0] ring_state;
  logic         [      N_RING-1:0][RX_RING_IDX_W-1:0] ring_err_slot;
  logic         [      N_RING-1:0][             31:0] ring_seq;
  logic                                               locked;
  logic                                               flush_busy;
  logic         [            13:0]                    frame_status;
  logic         [     RX_PAGE_W:0]                    free_cnt;
  logic         [     RX_PAGE_W:0]                    free_min;
  rx_evt_t      [N_RX_EVT_SRC-1:0]                    evt;
  rx_slot_evt_t                                       slot_evt;
  meter_t       [       N_ANT-1:0]                    meter;
  logic         [       N_ANT-1:0]                    clr_peak;
  logic         [       N_ANT-1:0]                    clr_clip;
  logic                                               irq;

  // outputs of the small-counter copy
  logic                                               s_awready;
  logic                                               s_wready;
  logic                                               s_bvalid;
  logic         [             1:0]                    s_bresp;
  logic                                               s_arready;
  logic                                               s_rvalid;
  logic         [            31:0]                    s_rdata;
  logic         [             1:0]                    s_rresp;
  logic                                               s_irq;

  initial clk = 1'b0;
  always #1 clk = !clk;

  tba_rx_regs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_awprot   (3'b010),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (arready),
      .i_axil_araddr   (araddr),
      .i_axil_arprot   (3'b010),
      .o_axil_rvalid   (rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (rdata),
      .o_axil_rresp    (rresp),
      .o_cfg           (cfg),
      .i_commit        (commit),
      .o_commit_req    (commit_req),
      .o_rx_advance    (advance),
      .o_sfn_init      (sfn_init),
      .o_relock        (relock),
      .o_ring_cfg      (ring_cfg),
      .o_ring_run      (ring_run),
      .o_ring_clr      (ring_clr),
      .o_ring_cons     (ring_cons),
      .i_ring_prod     (ring_prod),
      .i_ring_state    (ring_state),
      .i_ring_err_slot (ring_err_slot),
      .i_ring_seq      (ring_seq),
      .i_locked        (locked),
      .i_flush_busy    (flush_busy),
      .i_frame_status  (frame_status),
      .i_free_cnt      (free_cnt),
      .i_free_min      (free_min),
      .i_evt           (evt),
      .i_slot_evt      (slot_evt),
      .i_meter         (meter),
      .o_meter_clr_peak(clr_peak),
      .o_meter_clr_clip(clr_clip),
      .o_irq           (irq)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  tba_rx_regs #(
      .COUNTER_W(SMALL_W)
  ) u_small (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (s_awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_awprot   (3'b000),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (s_wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (s_bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (s_bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (s_arready),
      .i_axil_araddr   (araddr),
      .i_axil_arprot   (3'b000),
      .o_axil_rvalid   (s_rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (s_rdata),
      .o_axil_rresp    (s_rresp),
      .o_cfg           (),
      .i_commit        (commit),
      .o_commit_req    (),
      .o_rx_advance    (),
      .o_sfn_init      (),
      .o_relock        (),
      .o_ring_cfg      (),
      .o_ring_run      (),
      .o_ring_clr      (),
      .o_ring_cons     (),
      .i_ring_prod     (ring_prod),
      .i_ring_state    (ring_state),
      .i_ring_err_slot (ring_err_slot),
      .i_ring_seq      (ring_seq),
      .i_locked        (locked),
      .i_flush_busy    (flush_busy),
      .i_frame_status  (frame_status),
      .i_free_cnt      (free_cnt),
      .i_free_min      (free_min),
      .i_evt           (evt),
      .i_slot_evt      (slot_evt),
      .i_meter         (meter),
      .o_meter_clr_peak(),
      .o_meter_clr_clip(),
      .o_irq           (s_irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // REGISTER MAP, AS THE SPECIFICATION LISTS IT
  typedef enum int {
    K_ID,          // read-only constant
    K_IN,          // read-only, follows an input
    K_CTRL,
    K_IRQ_STATUS,
    K_RW,          // stores what was written, under the mask
    K_ADVANCE,     // clamped to RX_ADVANCE_MAX
    K_UPPTS,       // clamped to 2
    K_PLACE,       // ring placement, written only while the ring is stopped or in error
    K_SLOTS,       // ring placement, clamped to 2 .. 1024
    K_CONS,
    K_RING_CTRL,
    K_CNT,
    K_METER,       // read-only meter value
    K_METER_CLR    // meter value, write of bit 0 clears
  } kind_e;

  typedef struct {
    logic [11:0] addr;
    kind_e       kind;
    logic [31:0] mask;
    logic [31:0] reset;
    int          index;  // ring, antenna or event
    string       name;
  } reg_t;

  reg_t map[$];
  int slot_of[int];  // map index by word address

  function automatic void add(logic [11:0] addr, kind_e kind, logic [31:0] mask, logic [31:0] reset,
                              int index, string name);
    reg_t r;
    r.addr = addr;
    r.kind = kind;
    r.mask = mask;
    r.reset = reset;
    r.index = index;
    r.name = name;
    slot_of[int'(addr)] = map.size();
    map.push_back(r);
  endfunction

  function automatic void build_map();
    add(12'h000, K_ID, '1, 32'h5442_5258, -1, "ID");
    add(12'h004, K_ID, '1, 32'h0001_0001, -1, "VERSION");
    add(12'h008, K_CTRL, 32'h1, 0, -1, "CTRL");
    add(12'h00C, K_IN, 32'h7, 0, -1, "STATUS");
    add(12'h010, K_IRQ_STATUS, 32'hFFFF, 0, -1, "IRQ_STATUS");
    add(12'h014, K_RW, 32'hFFFF, 0, -1, "IRQ_ENABLE");
    add(12'h018, K_ADVANCE, 32'h7F_FFFF, 0, -1, "ADVANCE");
    add(12'h01C, K_RW, 32'h3FF, 0, -1, "SFN_INIT");
    add(12'h020, K_IN, 32'h3FFF, 0, -1, "FRAME_STATUS");
    add(12'h024, K_IN, 32'h00FF_00FF, 0, -1, "POOL_STATUS");
    add(12'h040, K_RW, 32'hF_FFFF, 32'hA_AAAA, -1, "TDD_PATTERN");
    add(12'h044, K_UPPTS, 32'h3, 0, -1, "UPPTS");
    add(12'h048, K_RW, 32'h1F, 10, -1, "METER_CTRL");
    add(12'h04C, K_RW, 32'hFFFF, 32'h7FFF, -1, "CLIP_LEVEL");
    for (int c = 0; c < 2; c++) begin
      logic [11:0] b;
      b = 12'h080 + 12'(c * 'h40);
      add(b + 12'h00, K_RW, 32'h1_7F01, 32'h6400, c, $sformatf("CAR%0d_CTRL", c));
      add(b + 12'h04, K_RW, 32'h3FF, 0, c, $sformatf("CAR%0d_CP_MASK", c));
      add(b + 12'h08, K_RW, 32'h7FF, 32'h352, c, $sformatf("CAR%0d_FFT_SHIFT", c));
      add(b + 12'h0C, K_RW, 32'h7F, 0, c, $sformatf("CAR%0d_FFT_ADV", c));
      add(b + 12'h10, K_RW, '1, 0, c, $sformatf("CAR%0d_NCO_FREQ", c));
      for (int a = 0; a < 4; a++) begin
        add(b + 12'h14 + 12'(4 * a), K_RW, 32'hFFFF, 32'h8000, c, $sformatf("CAR%0d_GAIN%0d", c, a
            ));
      end
      add(b + 12'h24, K_RW, 32'h03FF_001F, 0, c, $sformatf("CAR%0d_PRACH_CTRL", c));
      add(b + 12'h28, K_RW, '1, 0, c, $sformatf("CAR%0d_PRACH_NCO", c));
      add(b + 12'h2C, K_RW, 32'h7FF, 0, c, $sformatf("CAR%0d_PRACH_SHIFT", c));
    end
    for (int r = 0; r < 4; r++) begin
      logic [11:0] b;
      b = 12'h100 + 12'(r * 'h40);
      add(b + 12'h00, K_PLACE, 32'hFFFF_FFC0, 0, r, $sformatf("RING%0d_BASE_LO", r));
      add(b + 12'h04, K_PLACE, 32'hFF, 0, r, $sformatf("RING%0d_BASE_HI", r));
      add(b + 12'h08, K_SLOTS, 32'h7FF, 2, r, $sformatf("RING%0d_SLOTS", r));
      add(b + 12'h0C, K_PLACE, 32'hF_FFC0, 0, r, $sformatf("RING%0d_SLOT_STRIDE", r));
      add(b + 12'h10, K_PLACE, 32'hF_FFC0, 0, r, $sformatf("RING%0d_BLOCK_STRIDE", r));
      add(b + 12'h14, K_IN, 32'h3FF, 0, r, $sformatf("RING%0d_PROD", r));
      add(b + 12'h18, K_CONS, 32'h3FF, 0, r, $sformatf("RING%0d_CONS", r));
      add(b + 12'h1C, K_RING_CTRL, 32'h1, 0, r, $sformatf("RING%0d_CTRL", r));
      add(b + 12'h20, K_IN, 32'h3, 0, r, $sformatf("RING%0d_STATUS", r));
      add(b + 12'h24, K_IN, 32'h3FF, 0, r, $sformatf("RING%0d_ERR_SLOT", r));
      add(b + 12'h28, K_IN, '1, 0, r, $sformatf("RING%0d_SEQ", r));
    end
    for (int e = 0; e < 11; e++) begin
      add(12'h200 + 12'(4 * e), K_CNT, '1, 0, e, $sformatf("CNT%0d", e));
    end
    for (int a = 0; a < 4; a++) begin
      logic [11:0] b;
      b = 12'h280 + 12'(a * 'h10);
      add(b + 12'h0, K_METER, '1, 0, a, $sformatf("METER%0d_POWER_LO", a));
      add(b + 12'h4, K_METER, 32'hFFFF, 0, a, $sformatf("METER%0d_POWER_HI", a));
      add(b + 12'h8, K_METER_CLR, '1, 0, a, $sformatf("METER%0d_PEAK", a));
      add(b + 12'hC, K_METER_CLR, '1, 0, a, $sformatf("METER%0d_CLIP", a));
    end
  endfunction

  function automatic int find(logic [11:0] addr);
    int key;
    key = int'({addr[11:2], 2'b00});
    return slot_of.exists(key) ? slot_of[key] : -1;
  endfunction

  function automatic logic [11:0] ring_reg(int r, logic [11:0] offset);
    return 12'h100 + 12'(r * 'h40) + offset;
  endfunction

  function automatic logic [11:0] car_reg(int c, logic [11:0] offset);
    return 12'h080 + 12'(c * 'h40) + offset;
  endfunction

  // TEST STATE
  string  test_name;
  longint cyc;
  int     errors;
  int     n_checks;
  int     n_read_checks;
  int     n_write_checks;
  int     bp_pct;  // back-pressure on B and R, percent of cycles

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 40) $error("%s at cycle %0d: %s", test_name, cyc, msg);
  endtask

  task automatic expect32(string what, logic [31:0] got, logic [31:0] exp);
    n_checks++;
    if (got !== exp) fail($sformatf("%s: got %h, expected %h", what, got, exp));
  endtask

  function automatic logic [31:0] byte_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return byte_merge('0, '1, strb);
  endfunction

  function automatic bit placement_open(logic [1:0] state);
    return state == RXR_STOPPED || state == RXR_ERROR;
  endfunction

  // MODEL
  // Each monitor step n gives the state of every register in cycle n, from
  // the model of cycle n - 1, the inputs of cycles n - 1 and n - 2 and the
  // write whose update cycle is n.
  typedef struct {
    logic                       rst_n;
    rx_evt_t [N_RX_EVT_SRC-1:0] evt;
    rx_slot_evt_t               slot_evt;
    logic                       commit;
    logic                       locked;
    logic [N_RING-1:0][1:0]     ring_state;
    logic                       bvalid;
    logic                       rvalid;
  } snap_t;

  typedef struct {
    longint      due;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] narrow;
    logic [1:0]  resp;
  } rexp_t;

  logic [31:0] m_val[int];  // stored registers by address
  logic m_pend;
  rx_cfg_t m_frame;
  logic [N_RX_IRQ-1:0] m_status;
  logic [31:0] m_cnt[N_RX_EVT];
  logic [31:0] m_small[N_RX_EVT];
  logic m_irq;
  logic x_relock;
  logic [N_RING-1:0] x_clr;
  logic [N_ANT-1:0] x_peak;
  logic [N_ANT-1:0] x_clip;
  snap_t p1;
  snap_t p2;

  // monitor's view of the AXI channels
  bit aw_got;
  bit w_got;
  logic [11:0] aw_addr_h;
  logic [31:0] w_data_h;
  logic [3:0] w_strb_h;
  bit upd_due;
  logic [11:0] upd_addr;
  logic [31:0] upd_data;
  logic [3:0] upd_strb;
  bit snap_due;
  logic [11:0] snap_addr;
  rexp_t rexp_q[$];
  int b_hs_count;
  int r_hs_count;
  int wr_posted;
  int rd_posted;
  logic [31:0] r_data_log[$];
  int n_resets;

  // coverage of the coincidences the specification names
  int cov_commit_at_update;  // commit in the handshake cycle of a shadow write
  int cov_commit_at_handshake;  // commit in the update cycle of a shadow write
  int cov_set_wins_pend;  // commit and a COMMIT_REQ write meet
  int cov_clear_with_set;  // IRQ_STATUS clear meets a set of the same bit
  int cov_cnt_clear_with_inc;  // counter clear meets an increment
  int cov_small_saturated;
  int cov_multi_source;  // three or more sources raise one event bit in a cycle
  int cov_gated_write;  // placement write refused by the ring state
  int cov_error_entry;

  function automatic rx_cfg_t shadow_of_model();
    rx_cfg_t c;
    c = '0;
    c.tdd_pattern = m_val[12'h040][19:0];
    c.uppts_sym = m_val[12'h044][1:0];
    c.meter_log2 = m_val[12'h048][4:0];
    c.clip_level = m_val[12'h04C][15:0];
    for (int k = 0; k < 2; k++) begin
      logic [31:0] ctrl;
      logic [31:0] pctrl;
      ctrl = m_val[car_reg(k, 12'h00)];
      c.car_en[k] = ctrl[0];
      c.n_rb[k] = ctrl[14:8];
      c.comp[k] = ctrl[16];
      c.cp_ext_mask[k] = m_val[car_reg(k, 12'h04)][9:0];
      c.fft_shift[k] = m_val[car_reg(k, 12'h08)][10:0];
      c.fft_adv[k] = m_val[car_reg(k, 12'h0C)][6:0];
      c.nco_freq[k] = m_val[car_reg(k, 12'h10)];
      for (int a = 0; a < 4; a++) c.gain[2*a+k] = m_val[car_reg(k, 12'h14+12'(4*a))][15:0];
      pctrl = m_val[car_reg(k, 12'h24)];
      c.prach[k].en = pctrl[0];
      c.prach[k].format = pctrl[3:1];
      c.prach[k].even_only = pctrl[4];
      c.prach[k].sf_mask = pctrl[25:16];
      c.prach[k].nco_freq = m_val[car_reg(k, 12'h28)];
      c.prach[k].fft_shift = m_val[car_reg(k, 12'h2C)][10:0];
    end
    return c;
  endfunction

  // The frame bank disables a carrier with an RB count outside 6 to 100 and
  // PRACH with a format above 4
  function automatic rx_cfg_t frame_rule(rx_cfg_t c);
    rx_cfg_t f;
    f = c;
    for (int k = 0; k < 2; k++) begin
      if (c.n_rb[k] < 6 || c.n_rb[k] > 100) f.car_en[k] = 1'b0;
      if (c.prach[k].format > 4) f.prach[k].en = 1'b0;
    end
    return f;
  endfunction

  function automatic rx_ring_cfg_t ring_of_model(int r);
    rx_ring_cfg_t g;
    g.base = {m_val[ring_reg(r, 12'h04)][7:0], m_val[ring_reg(r, 12'h00)]};
    g.slots = m_val[ring_reg(r, 12'h08)][10:0];
    g.slot_stride = m_val[ring_reg(r, 12'h0C)][19:0];
    g.block_stride = m_val[ring_reg(r, 12'h10)][19:0];
    return g;
  endfunction

  function automatic void model_reset();
    m_val.delete();
    foreach (map[i]) begin
      if (map[i].kind inside {K_RW, K_ADVANCE, K_UPPTS, K_PLACE, K_SLOTS, K_CONS, K_RING_CTRL})
        m_val[int'(map[i].addr)] = map[i].reset;
    end
    m_pend   = 1'b0;
    m_frame  = frame_rule(shadow_of_model());
    m_status = '0;
    m_irq    = 1'b0;
    for (int e = 0; e < N_RX_EVT; e++) begin
      m_cnt[e]   = 0;
      m_small[e] = 0;
    end
  endfunction

  // Value of a register in the current cycle, 0 for an unmapped address
  function automatic logic [31:0] reg_value(logic [11:0] addr, bit small_copy);
    int   i;
    reg_t r;
    i = find(addr);
    if (i < 0) return 0;
    r = map[i];
    case (r.kind)
      K_ID: return r.reset;
      K_CTRL: return {31'b0, m_pend};
      K_IRQ_STATUS: return 32'(m_status);
      K_CNT: return small_copy ? m_small[r.index] : m_cnt[r.index];
      K_METER, K_METER_CLR: begin
        case (r.addr[3:2])
          2'd0: return meter[r.index].power[31:0];
          2'd1: return {16'b0, meter[r.index].power[47:32]};
          2'd2: return meter[r.index].peak;
          default: return meter[r.index].clip;
        endcase
      end
      K_IN: begin
        if (r.addr == 12'h00C) return {29'b0, flush_busy, m_pend, locked};
        if (r.addr == 12'h020) return {18'b0, frame_status};
        if (r.addr == 12'h024) return {8'b0, free_min, 8'b0, free_cnt};
        case (r.addr[5:2])
          4'h5: return {22'b0, ring_prod[r.index]};
          4'h8: return {30'b0, ring_state[r.index]};
          4'h9: return {22'b0, ring_err_slot[r.index]};
          default: return ring_seq[r.index];
        endcase
      end
      default: return m_val[int'(r.addr)];
    endcase
  endfunction

  // Write with update cycle n; returns the expected response
  function automatic logic [1:0] apply_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                             logic [N_RX_EVT-1:0][3:0] inc);
    int i;
    reg_t r;
    logic [31:0] merged;
    int key;
    bit cmd;
    i = find(addr);
    if (i < 0) return AXI_RESP_SLVERR;
    r   = map[i];
    key = int'(r.addr);
    cmd = strb[0] && data[0];
    if (m_val.exists(key)) merged = byte_merge(m_val[key], data, strb);
    else merged = '0;
    case (r.kind)
      K_ID, K_IN, K_METER: return AXI_RESP_SLVERR;
      K_CTRL: begin
        if (cmd) begin
          if (p1.commit) cov_set_wins_pend++;
          m_pend = 1'b1;
        end
        x_relock = strb[0] && data[1];
      end
      K_IRQ_STATUS: begin
        m_status = m_status & ~N_RX_IRQ'(data & strb_mask(strb));
      end
      K_RW: begin
        if (addr >= 12'h040 && addr < 12'h100 && p1.commit) cov_commit_at_update++;
        m_val[key] = merged & r.mask;
      end
      K_ADVANCE: m_val[key] = (merged > ADVANCE_LIMIT) ? ADVANCE_LIMIT : merged;
      K_UPPTS: m_val[key] = (merged > 2) ? 32'd2 : merged;
      K_PLACE, K_SLOTS: begin
        if (placement_open(p1.ring_state[r.index])) begin
          if (r.kind == K_SLOTS)
            m_val[key] = (merged < 2) ? 32'd2 : (merged > 1024) ? 32'd1024 : merged;
          else m_val[key] = merged & r.mask;
        end else begin
          cov_gated_write++;
        end
      end
      K_CONS: m_val[key] = merged & r.mask;
      K_RING_CTRL: begin
        if (strb[0]) begin
          m_val[key] = {31'b0, data[0]};
          if (data[1] && placement_open(p1.ring_state[r.index])) begin
            x_clr[r.index] = 1'b1;
            m_val[int'(ring_reg(r.index, 12'h18))] = 0;
          end
        end
      end
      K_CNT: begin
        if (cmd) begin
          if (inc[r.index] != 0) cov_cnt_clear_with_inc++;
          m_cnt[r.index]   = 32'(inc[r.index]);
          m_small[r.index] = 32'(inc[r.index]);
        end
      end
      K_METER_CLR: begin
        if (r.addr[3:2] == 2'd2) x_peak[r.index] = cmd;
        else x_clip[r.index] = cmd;
      end
      default: begin
      end
    endcase
    return AXI_RESP_OKAY;
  endfunction

  function automatic snap_t sample ();
    snap_t s;
    s.rst_n      = rst_n;
    s.evt        = evt;
    s.slot_evt   = slot_evt;
    s.commit     = commit;
    s.locked     = locked;
    s.ring_state = ring_state;
    s.bvalid     = bvalid;
    s.rvalid     = rvalid;
    return s;
  endfunction

  // MONITOR STEP
  task automatic monitor_step();
    snap_t                     cur;
    logic  [N_RX_IRQ-1:0]      sets;
    logic  [N_RX_EVT-1:0][3:0] inc;
    logic  [  N_RING-1:0]      entry;
    logic  [         1:0]      exp_bresp;
    bit                        updated;

    cur       = sample ();
    x_relock  = 1'b0;
    x_clr     = '0;
    x_peak    = '0;
    x_clip    = '0;
    updated   = 1'b0;
    exp_bresp = AXI_RESP_OKAY;

    if (!p1.rst_n) begin
      model_reset();
    end else begin
      // o_irq follows status and enable of the cycle before
      m_irq = |(m_status & m_val[12'h014][N_RX_IRQ-1:0]);

      // sources of this cycle
      sets  = '0;
      inc   = '0;
      entry = '0;
      if (p2.rst_n) begin
        for (int e = 0; e < N_RX_EVT; e++) begin
          int n;
          n = 0;
          for (int s = 0; s < N_RX_EVT_SRC; s++) n += int'(p2.evt[s][e]);
          inc[e]  = 4'(n);
          sets[e] = n != 0;
          if (n >= 3) cov_multi_source++;
        end
      end
      sets[BUS_ERR_BIT]     = sets[BUS_ERR_BIT] | (|p1.slot_evt.ring_err);
      sets[RX_IRQ_SF_DONE0] = p1.slot_evt.sf_done[0];
      sets[RX_IRQ_SF_DONE1] = p1.slot_evt.sf_done[1];
      sets[RX_IRQ_PRACH]    = p1.slot_evt.prach_slot;
      sets[RX_IRQ_COMMIT]   = p1.commit;
      sets[RX_IRQ_LOCKED]   = p1.locked && !(p2.rst_n && p2.locked);
      for (int r = 0; r < N_RING; r++) begin
        logic [1:0] prior;
        prior    = p2.rst_n ? p2.ring_state[r] : RXR_STOPPED;
        entry[r] = p1.ring_state[r] == RXR_ERROR && prior != RXR_ERROR;
        if (entry[r]) cov_error_entry++;
      end

      // commit: the frame bank takes the shadow of the cycle before
      if (p1.commit) begin
        m_frame = frame_rule(shadow_of_model());
        m_pend  = 1'b0;
      end

      for (int e = 0; e < N_RX_EVT; e++) begin
        logic [32:0] total;
        total    = 33'(m_cnt[e]) + 33'(inc[e]);
        m_cnt[e] = total[32] ? 32'hFFFF_FFFF : total[31:0];
        m_small[e] = (m_small[e] + 32'(inc[e]) > SMALL_MAX) ? SMALL_MAX : m_small[e] + 32'(inc[e]);
        if (m_small[e] == SMALL_MAX) cov_small_saturated++;
      end

      // write in its update cycle
      if (upd_due) begin
        logic [N_RX_IRQ-1:0] status_prior;
        status_prior = m_status;
        if (upd_addr >= 12'h040 && upd_addr < 12'h100 && cur.commit) cov_commit_at_handshake++;
        exp_bresp = apply_write(upd_addr, upd_data, upd_strb, inc);
        updated   = 1'b1;
        if (|((status_prior & ~m_status) & sets)) cov_clear_with_set++;
      end

      m_status = m_status | sets;
      for (int r = 0; r < N_RING; r++) begin
        if (entry[r]) m_val[int'(ring_reg(r, 12'h1C))] = 0;
      end
    end
    upd_due = 1'b0;

    // read snapshot in the cycle after the AR handshake
    if (snap_due && p1.rst_n) begin
      rexp_t x;
      x.due = cyc + 2;
      x.addr = snap_addr;
      x.data = reg_value(snap_addr, 1'b0);
      x.narrow = reg_value(snap_addr, 1'b1);
      x.resp = (find(snap_addr) < 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rexp_q.push_back(x);
    end
    snap_due = 1'b0;

    check_outputs(cur, updated, exp_bresp);

    // handshakes of this cycle
    if (!cur.rst_n) begin
      n_checks++;
      if (awready || wready || arready || bvalid || rvalid || s_awready || s_wready || s_arready ||
          s_bvalid || s_rvalid)
        fail("ready or valid high in reset");
      aw_got = 1'b0;
      w_got  = 1'b0;
      rexp_q.delete();
    end else begin
      if (!p1.rst_n) begin
        n_checks++;
        if (awready || wready || arready) fail("ready high in the first cycle after reset");
      end
      if (awvalid && awready) begin
        aw_got    = 1'b1;
        aw_addr_h = awaddr;
      end
      if (wvalid && wready) begin
        w_got    = 1'b1;
        w_data_h = wdata;
        w_strb_h = wstrb;
      end
      if (aw_got && w_got) begin
        upd_due  = 1'b1;
        upd_addr = aw_addr_h;
        upd_data = w_data_h;
        upd_strb = w_strb_h;
        aw_got   = 1'b0;
        w_got    = 1'b0;
      end
      if (arvalid && arready) begin
        snap_due  = 1'b1;
        snap_addr = araddr;
      end
      if (bvalid && bready) b_hs_count++;
      if (rvalid && rready) begin
        r_hs_count++;
        r_data_log.push_back(rdata);
      end
    end
    if (!cur.rst_n && p1.rst_n) n_resets++;
    p2 = p1;
    p1 = cur;
  endtask

  task automatic check_outputs(snap_t cur, bit updated, logic [1:0] exp_bresp);
    n_checks++;
    if (cfg !== m_frame) fail($sformatf("o_cfg %h, expected %h", cfg, m_frame));
    if (commit_req !== m_pend) fail($sformatf("o_commit_req %b, expected %b", commit_req, m_pend));
    if (32'(advance) !== m_val[12'h018]) fail("o_rx_advance");
    if (32'(sfn_init) !== m_val[12'h01C]) fail("o_sfn_init");
    if (relock !== x_relock) fail($sformatf("o_relock %b, expected %b", relock, x_relock));
    if (clr_peak !== x_peak) fail($sformatf("o_meter_clr_peak %b, expected %b", clr_peak, x_peak));
    if (clr_clip !== x_clip) fail($sformatf("o_meter_clr_clip %b, expected %b", clr_clip, x_clip));
    if (ring_clr !== x_clr) fail($sformatf("o_ring_clr %b, expected %b", ring_clr, x_clr));
    for (int r = 0; r < N_RING; r++) begin
      if (ring_cfg[r] !== ring_of_model(r))
        fail($sformatf("o_ring_cfg[%0d] %h, expected %h", r, ring_cfg[r], ring_of_model(r)));
      if (ring_run[r] !== m_val[int'(ring_reg(r, 12'h1C))][0])
        fail($sformatf("o_ring_run[%0d] %b", r, ring_run[r]));
      if (32'(ring_cons[r]) !== m_val[int'(ring_reg(r, 12'h18))])
        fail($sformatf(
             "o_ring_cons[%0d] %0d, expected %0d", r, ring_cons[r], m_val[int'(ring_reg(r, 12'h18))]
             ));
    end
    if (irq !== m_irq || s_irq !== m_irq)
      fail($sformatf("o_irq %b/%b, expected %b", irq, s_irq, m_irq));
    if (s_awready !== awready || s_wready !== wready || s_arready !== arready || s_bvalid !== bvalid ||
        s_rvalid !== rvalid || (bvalid && s_bresp !== bresp) || (rvalid && s_rresp !== rresp))
      fail("the small-counter copy handshakes differently");

    // B: rises in the update cycle
    if (updated && cur.rst_n) begin
      n_write_checks++;
      if (!(bvalid && !p1.bvalid))
        fail($sformatf("no BVALID rise in the update cycle of %h", upd_addr));
      else if (bresp !== exp_bresp)
        fail($sformatf("write %h: BRESP %0d, expected %0d", upd_addr, bresp, exp_bresp));
    end else if (bvalid && !p1.bvalid && cur.rst_n) begin
      fail("BVALID rose without a write");
    end

    // R: rises three cycles after the AR handshake with the value of the cycle after it
    if (rvalid && !p1.rvalid && cur.rst_n) begin
      if (rexp_q.size() == 0) begin
        fail("RVALID rose without a read");
      end else begin
        rexp_t x;
        x = rexp_q.pop_front();
        n_read_checks++;
        if (x.due != cyc)
          fail($sformatf("read %h: RVALID in cycle %0d, expected %0d", x.addr, cyc, x.due));
        if (rdata !== x.data || rresp !== x.resp)
          fail($sformatf(
               "read %h: %h resp %0d, expected %h resp %0d", x.addr, rdata, rresp, x.data, x.resp));
        if (s_rdata !== x.narrow)
          fail($sformatf("small copy read %h: %h, expected %h", x.addr, s_rdata, x.narrow));
      end
    end else if (rexp_q.size() != 0 && rexp_q[0].due == cyc && cur.rst_n) begin
      fail($sformatf("read %h: no RVALID in cycle %0d", rexp_q[0].addr, cyc));
      void'(rexp_q.pop_front());
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      #0.6;
      monitor_step();
    end
  end

  // STIMULUS OF THE OTHER UNITS
  bit auto_inputs;
  int evt_pct;
  int slot_pct;
  int commit_pct;
  int state_pct;

  task automatic quiet_inputs();
    evt           = '0;
    slot_evt      = '0;
    commit        = 1'b0;
    locked        = 1'b0;
    flush_busy    = 1'b0;
    ring_state    = '0;
    ring_prod     = '0;
    ring_err_slot = '0;
    ring_seq      = '0;
    frame_status  = '0;
    free_cnt      = '0;
    free_min      = '0;
    meter         = '0;
  endtask

  task automatic random_status_inputs();
    flush_busy   = 1'($urandom);
    frame_status = 14'($urandom);
    free_cnt     = 8'($urandom);
    free_min     = 8'($urandom);
    for (int r = 0; r < N_RING; r++) begin
      ring_prod[r]     = 10'($urandom);
      ring_err_slot[r] = 10'($urandom);
      ring_seq[r]      = $urandom;
    end
    for (int a = 0; a < N_ANT; a++) begin
      meter[a].power = {16'($urandom), $urandom};
      meter[a].peak  = $urandom;
      meter[a].clip  = $urandom;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      #0.2;
      if (auto_inputs) begin
        for (int s = 0; s < N_RX_EVT_SRC; s++) begin
          for (int e = 0; e < N_RX_EVT; e++) evt[s][e] = $urandom_range(99) < evt_pct;
        end
        slot_evt.prach_slot = $urandom_range(99) < slot_pct;
        slot_evt.sf_done    = {$urandom_range(99) < slot_pct, $urandom_range(99) < slot_pct};
        slot_evt.ring_err   = ($urandom_range(99) < slot_pct) ? 4'(1 << $urandom_range(3)) : 4'b0;
        commit              = $urandom_range(99) < commit_pct;
        if ($urandom_range(99) < 3) locked = !locked;
        for (int r = 0; r < N_RING; r++) begin
          if ($urandom_range(99) < state_pct) ring_state[r] = 2'($urandom);
        end
        if ($urandom_range(99) < 10) random_status_inputs();
      end
    end
  end

  // B and R back-pressure
  initial begin
    forever begin
      @(negedge clk);
      #0.2;
      bready = $urandom_range(99) >= bp_pct;
      rready = $urandom_range(99) >= bp_pct;
    end
  end

  // AXI MASTER
  // Every task starts and ends at the drive point of a cycle (negedge + 0.2).
  task automatic next_cycle();
    @(negedge clk);
    #0.2;
  endtask

  // One channel at a time: wait, raise VALID and hold it up to the handshake
  task automatic offer_aw(logic [11:0] addr, int delay);
    repeat (delay) next_cycle();
    awaddr  = addr;
    awvalid = 1'b1;
    forever begin
      bit taken;
      taken = awready;
      next_cycle();
      if (taken) break;
    end
    awvalid = 1'b0;
    awaddr  = 'x;
  endtask

  task automatic offer_w(logic [31:0] data, logic [3:0] strb, int delay);
    repeat (delay) next_cycle();
    wdata  = data;
    wstrb  = strb;
    wvalid = 1'b1;
    forever begin
      bit taken;
      taken = wready;
      next_cycle();
      if (taken) break;
    end
    wvalid = 1'b0;
    wdata  = 'x;
    wstrb  = 'x;
  endtask

  // AW and W together, or one of them up to three cycles ahead; returns after
  // both handshakes and leaves the B response to the monitor
  task automatic wr_post(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    int lag;
    int aw_delay;
    int w_delay;
    lag      = $urandom_range(3);
    aw_delay = 0;
    w_delay  = 0;
    case ($urandom_range(
        2
    ))
      1: w_delay = lag;
      2: aw_delay = lag;
      default: begin
      end
    endcase
    fork
      offer_aw(addr, aw_delay);
      offer_w(data, strb, w_delay);
    join
    wr_posted++;
  endtask

  // Write and wait for its B handshake
  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    int ticket;
    ticket = wr_posted;
    wr_post(addr, data, strb);
    while (b_hs_count <= ticket) next_cycle();
  endtask

  task automatic rd_post(logic [11:0] addr);
    araddr  = addr;
    arvalid = 1'b1;
    forever begin
      bit taken;
      taken = arready;
      next_cycle();
      if (taken) break;
    end
    arvalid = 1'b0;
    araddr  = 'x;
    rd_posted++;
  endtask

  // Read and return the data; the monitor checks it as well
  task automatic rd(logic [11:0] addr, output logic [31:0] data);
    int ticket;
    ticket = rd_posted;
    rd_post(addr);
    while (r_hs_count <= ticket) next_cycle();
    data = r_data_log[ticket];
  endtask

  task automatic rd_expect(logic [11:0] addr, logic [31:0] exp, string what);
    logic [31:0] v;
    rd(addr, v);
    expect32(what, v, exp);
  endtask

  // Wait until no access is in flight
  task automatic drain();
    int guard;
    guard = 0;
    while ((aw_got || w_got || upd_due || snap_due || rexp_q.size() != 0 || bvalid || rvalid) &&
           guard < 200) begin
      next_cycle();
      guard++;
    end
    next_cycle();
  endtask

  function automatic logic [11:0] random_mapped_addr();
    return map[$urandom_range(map.size()-1)].addr;
  endfunction

  function automatic logic [11:0] random_addr();
    int k;
    k = $urandom_range(99);
    if (k < 80) return random_mapped_addr();
    if (k < 90) return random_mapped_addr() | 12'($urandom_range(3));
    return 12'($urandom);
  endfunction

  // Data that mostly leaves the commands alone
  function automatic logic [31:0] random_data(logic [11:0] addr);
    int i;
    i = find(addr);
    if (i >= 0 && map[i].kind inside {K_CNT, K_IRQ_STATUS, K_RING_CTRL, K_CTRL, K_METER_CLR} &&
        $urandom_range(
            99
        ) < 60)
      return $urandom & 32'hFFFF_FFFC;
    return $urandom;
  endfunction

  // TEST SECTIONS
  // Reset values, access types, strobes, clamps and unmapped addresses
  task automatic test_map();
    logic [11:0] unmapped[$];
    logic [ 3:0] s;

    auto_inputs = 1'b0;
    quiet_inputs();
    random_status_inputs();
    next_cycle();
    foreach (map[i]) rd_post(map[i].addr);
    drain();

    // reset values named by the specification
    rd_expect(12'h000, 32'h5442_5258, "ID");
    rd_expect(12'h004, 32'h0001_0001, "VERSION");
    rd_expect(12'h040, 32'h000A_AAAA, "TDD_PATTERN reset, FDD");
    rd_expect(12'h048, 32'd10, "METER_CTRL reset");
    rd_expect(12'h04C, 32'h7FFF, "CLIP_LEVEL reset");
    rd_expect(12'h0C0, 32'h0000_6400, "CAR1_CTRL reset");
    rd_expect(12'h088, 32'h352, "CAR0_FFT_SHIFT reset");
    rd_expect(12'h0E0, 32'h8000, "CAR1_GAIN3 reset");
    rd_expect(12'h1C8, 32'd2, "RING3_SLOTS reset");
    expect32("o_cfg gain reset", 32'(cfg.gain[7]), 32'h8000);
    expect32("o_cfg TDD reset", 32'(cfg.tdd_pattern), 32'hA_AAAA);

    // unmapped addresses
    unmapped = '{
        12'h028,
        12'h03C,
        12'h050,
        12'h07C,
        12'h0B0,
        12'h0BC,
        12'h0F0,
        12'h0FC,
        12'h12C,
        12'h13C,
        12'h16C,
        12'h1FC,
        12'h22C,
        12'h27C,
        12'h2C0,
        12'h2FC,
        12'h400,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      rd_post(unmapped[i]);
      wr_post(unmapped[i], $urandom);
    end
    drain();

    // every writable register: ones, zeros, then random data with random strobes
    foreach (map[i]) begin
      if (!(map[i].kind inside {K_RW, K_ADVANCE, K_UPPTS, K_PLACE, K_SLOTS, K_CONS, K_RING_CTRL}))
        continue;
      for (int k = 0; k < 4; k++) begin
        s = (k >= 2) ? 4'($urandom) : 4'hF;
        wr_post(map[i].addr, (k == 0) ? 32'hFFFF_FFFF : (k == 1) ? 32'h0 : $urandom & 32'hFFFF_FFFD,
                s);
        rd_post(map[i].addr);
      end
    end

    // read-only registers refuse writes and keep their value
    foreach (map[i]) begin
      if (!(map[i].kind inside {K_ID, K_IN, K_METER})) continue;
      wr_post(map[i].addr, $urandom);
      rd_post(map[i].addr);
    end
    drain();

    // clamps
    wr(12'h018, ADVANCE_LIMIT + 1);
    rd_expect(12'h018, ADVANCE_LIMIT, "ADVANCE above the limit");
    expect32("o_rx_advance", 32'(advance), ADVANCE_LIMIT);
    wr(12'h018, 32'h0080_0000);
    rd_expect(12'h018, ADVANCE_LIMIT, "ADVANCE of 2^23");
    wr(12'h018, 12345);
    rd_expect(12'h018, 12345, "ADVANCE");
    wr(12'h044, 3);
    rd_expect(12'h044, 2, "UPPTS of 3");
    wr(12'h044, 1);
    rd_expect(12'h044, 1, "UPPTS of 1");
    wr(12'h108, 0);
    rd_expect(12'h108, 2, "SLOTS of 0");
    wr(12'h108, 1);
    rd_expect(12'h108, 2, "SLOTS of 1");
    wr(12'h108, 1024);
    rd_expect(12'h108, 1024, "SLOTS of 1024");
    wr(12'h108, 1025);
    rd_expect(12'h108, 1024, "SLOTS of 1025");
    wr(12'h108, 32'h0001_0005);
    rd_expect(12'h108, 1024, "SLOTS with a high bit");
    wr(12'h108, 32'd100);
    wr(12'h108, 32'h0000_0203, 4'b0001);
    rd_expect(12'h108, 3, "SLOTS low byte only");
    expect32("o_ring_cfg slots", 32'(ring_cfg[0].slots), 3);

    // unaligned byte addresses select the same word
    wr(12'h01E, 32'h155);
    rd_expect(12'h01D, 32'h155, "SFN_INIT through unaligned addresses");
    expect32("o_sfn_init", 32'(sfn_init), 32'h155);
    drain();
  endtask

  // Shadow bank, frame bank and commit request
  task automatic write_at_commit(logic [11:0] addr, logic [31:0] data, int offset);
    // offset -1: commit in the cycle before the handshake, 0: in its cycle, +1: in the update cycle
    while (!(awready && wready)) next_cycle();
    if (offset == -1) begin
      commit = 1'b1;
      next_cycle();
      commit = 1'b0;
    end
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = addr;
    wdata   = data;
    wstrb   = 4'hF;
    commit  = offset == 0;
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    commit  = offset == 1;
    next_cycle();
    commit = 1'b0;
    drain();
  endtask

  task automatic pulse_commit();
    commit = 1'b1;
    next_cycle();
    commit = 1'b0;
    next_cycle();
  endtask

  task automatic test_shadow();
    logic [31:0] old;
    int shadow_regs[$];
    int rb_list[$];

    rb_list = '{0, 5, 6, 7, 50, 99, 100, 101, 127};

    auto_inputs = 1'b0;
    quiet_inputs();
    next_cycle();

    // writes reach the shadow only
    wr(12'h040, 32'h5_5555);
    wr(12'h080, 32'h0001_3201);
    wr(12'h090, 32'h1234_5678);
    expect32("frame TDD before commit", 32'(cfg.tdd_pattern), 32'hA_AAAA);
    expect32("frame car_en before commit", 32'(cfg.car_en), 0);
    wr(12'h008, 1);
    rd_expect(12'h00C, 32'h2, "STATUS commit pending");
    rd_expect(12'h008, 32'h1, "CTRL commit request");
    expect32("o_commit_req", 32'(commit_req), 1);
    pulse_commit();
    expect32("o_commit_req after the commit", 32'(commit_req), 0);
    expect32("frame TDD", 32'(cfg.tdd_pattern), 32'h5_5555);
    expect32("frame car_en", 32'(cfg.car_en[0]), 1);
    expect32("frame n_rb", 32'(cfg.n_rb[0]), 32'h32);
    expect32("frame compressed", 32'(cfg.comp[0]), 1);
    expect32("frame NCO", cfg.nco_freq[0], 32'h1234_5678);
    rd_expect(12'h00C, 32'h0, "STATUS after the commit");
    wr(12'h008, 32'h0);
    expect32("CTRL write of 0 requests nothing", 32'(commit_req), 0);
    wr(12'h008, 32'h1, 4'b1110);
    expect32("CTRL without strobe 0 requests nothing", 32'(commit_req), 0);

    // carrier enable rule: RB counts 6 to 100 only
    foreach (rb_list[k]) begin
      int n_rb;
      n_rb = rb_list[k];
      wr(12'h0C0, 32'h1 | (32'(n_rb) << 8));
      pulse_commit();
      expect32($sformatf("car_en at %0d RBs", n_rb), 32'(cfg.car_en[1]),
               (n_rb >= 6 && n_rb <= 100) ? 1 : 0);
      expect32($sformatf("n_rb at %0d RBs", n_rb), 32'(cfg.n_rb[1]), n_rb);
      rd_expect(12'h0C0, 32'h1 | (32'(n_rb) << 8), "CAR1_CTRL as written");
    end

    // PRACH enable rule: formats 0 to 4 only
    for (int f = 0; f < 8; f++) begin
      wr(12'h0A4, 32'h0155_0001 | (32'(f) << 1));
      pulse_commit();
      expect32($sformatf("PRACH en at format %0d", f), 32'(cfg.prach[0].en), (f <= 4) ? 1 : 0);
      expect32($sformatf("PRACH format %0d", f), 32'(cfg.prach[0].format), f);
      expect32("PRACH subframes", 32'(cfg.prach[0].sf_mask), 32'h155);
    end

    // a write whose handshake is in the commit cycle misses it
    old = 32'(cfg.fft_adv[0]);
    write_at_commit(12'h08C, 32'h55, 0);
    expect32("FFT_ADV written in the commit cycle", 32'(cfg.fft_adv[0]), old);
    pulse_commit();
    expect32("FFT_ADV at the next commit", 32'(cfg.fft_adv[0]), 32'h55);
    write_at_commit(12'h08C, 32'h2A, -1);
    expect32("FFT_ADV written after the commit", 32'(cfg.fft_adv[0]), 32'h55);
    write_at_commit(12'h08C, 32'h3C, 1);
    expect32("FFT_ADV updated in the commit cycle", 32'(cfg.fft_adv[0]), 32'h3C);

    // a request whose handshake is in the commit cycle stays pending
    write_at_commit(12'h008, 32'h1, 0);
    expect32("request in the commit cycle stays", 32'(commit_req), 1);
    pulse_commit();
    expect32("request served by the next commit", 32'(commit_req), 0);
    write_at_commit(12'h008, 32'h1, 1);
    expect32("request cleared by a commit in its update cycle", 32'(commit_req), 0);

    // random shadow writes against random commits
    foreach (map[i]) begin
      if (map[i].addr >= 12'h040 && map[i].addr < 12'h100) shadow_regs.push_back(i);
    end
    commit_pct  = 15;
    evt_pct     = 0;
    slot_pct    = 0;
    state_pct   = 0;
    auto_inputs = 1'b1;
    repeat (600) begin
      int i;
      i = shadow_regs[$urandom_range(shadow_regs.size()-1)];
      if ($urandom_range(99) < 10) wr_post(12'h008, 1);
      else wr_post(map[i].addr, $urandom, 4'($urandom));
      if ($urandom_range(99) < 30) rd_post(map[i].addr);
    end
    drain();
    auto_inputs = 1'b0;
    commit = 1'b0;
    next_cycle();
  endtask

  // Relock pulse and meter clears
  task automatic test_commands();
    int pulses;
    auto_inputs = 1'b0;
    quiet_inputs();
    random_status_inputs();
    next_cycle();
    pulses = 0;
    fork
      begin
        wr(12'h008, 32'h2);
        wr(12'h008, 32'h2, 4'b1110);
        wr(12'h008, 32'h3);
        wr(12'h008, 32'hFFFF_FFFE, 4'b0001);
        wr(12'h008, 32'h0);
        drain();
      end
      begin
        repeat (60) begin
          if (relock) pulses++;
          next_cycle();
        end
      end
    join
    expect32("relock pulses", pulses, 3);
    rd_expect(12'h008, 32'h1, "CTRL reads the commit request only");
    pulse_commit();

    for (int a = 0; a < N_ANT; a++) begin
      wr(12'h288 + 12'(16 * a), 32'h1);
      wr(12'h28C + 12'(16 * a), 32'h1);
      wr(12'h288 + 12'(16 * a), 32'h1, 4'b1110);
      wr(12'h28C + 12'(16 * a), 32'h0);
      wr(12'h280 + 12'(16 * a), 32'h1);
      rd_post(12'h280 + 12'(16 * a));
      rd_post(12'h284 + 12'(16 * a));
      rd_post(12'h288 + 12'(16 * a));
      rd_post(12'h28C + 12'(16 * a));
    end
    drain();
  endtask

  // Ring placement gating, clear command, run level and indices
  task automatic test_rings();
    auto_inputs = 1'b0;
    quiet_inputs();
    random_status_inputs();
    next_cycle();
    for (int r = 0; r < N_RING; r++) begin
      for (int s = 0; s < 4; s++) begin
        logic [31:0] prior;
        logic [31:0] v;
        ring_state[r] = 2'(s);
        next_cycle();
        rd(ring_reg(r, 12'h00), prior);
        wr(ring_reg(r, 12'h00), 32'hABCD_EF7F ^ 32'(s << 8));
        wr(ring_reg(r, 12'h04), 32'h5A ^ 32'(s));
        wr(ring_reg(r, 12'h08), 32'd100 + 32'(s));
        wr(ring_reg(r, 12'h0C), 32'h0004_B3FF);
        wr(ring_reg(r, 12'h10), 32'h0001_2C3F);
        rd(ring_reg(r, 12'h00), v);
        expect32($sformatf("ring %0d state %0d BASE_LO", r, s), v, placement_open(2'(s)
                 ) ? (32'hABCD_EF40 ^ 32'(s << 8)) : prior);
        if (placement_open(2'(s))) begin
          expect32("BASE in o_ring_cfg", 32'(ring_cfg[r].base[39:32]), 32'h5A ^ 32'(s));
          expect32("SLOTS in o_ring_cfg", 32'(ring_cfg[r].slots), 100 + s);
          expect32("SLOT_STRIDE in o_ring_cfg", 32'(ring_cfg[r].slot_stride), 32'h0004_B3C0);
          expect32("BLOCK_STRIDE in o_ring_cfg", 32'(ring_cfg[r].block_stride), 32'h0001_2C00);
        end

        // CONS at any time, also at or above SLOTS
        wr(ring_reg(r, 12'h18), 32'd700 + 32'(s));
        rd_expect(ring_reg(r, 12'h18), 32'd700 + 32'(s), "CONS as written");
        expect32("o_ring_cons", 32'(ring_cons[r]), 32'd700 + 32'(s));

        // clear only while stopped or in error
        wr(ring_reg(r, 12'h1C), 32'h2);
        expect32($sformatf("ring %0d state %0d CONS after clear", r, s), 32'(ring_cons[r]),
                 placement_open(2'(s)) ? 0 : 700 + s);
        expect32("run level after clear", 32'(ring_run[r]), 0);
        wr(ring_reg(r, 12'h1C), 32'h3);
        expect32("run level", 32'(ring_run[r]), 1);
        rd_expect(ring_reg(r, 12'h1C), 32'h1, "RING_CTRL reads the run level");
        wr(ring_reg(r, 12'h1C), 32'h0, 4'b1110);
        expect32("run level without strobe 0", 32'(ring_run[r]), 1);
        wr(ring_reg(r, 12'h1C), 32'h0);
        expect32("run level cleared", 32'(ring_run[r]), 0);
      end

      // the run level drops once when the ring enters ERROR
      ring_state[r] = RXR_RUNNING;
      wr(ring_reg(r, 12'h1C), 32'h1);
      ring_state[r] = RXR_ERROR;
      expect32("run in the first error cycle", 32'(ring_run[r]), 1);
      next_cycle();
      expect32("run after the error", 32'(ring_run[r]), 0);
      rd_expect(ring_reg(r, 12'h1C), 32'h0, "RING_CTRL after the error");
      wr(ring_reg(r, 12'h1C), 32'h1);
      repeat (4) next_cycle();
      expect32("restart in error", 32'(ring_run[r]), 1);
      ring_state[r] = RXR_RUNNING;
      wr(ring_reg(r, 12'h1C), 32'h0);
      ring_state[r] = RXR_STOPPED;
      for (int k = 5; k < 11; k++) rd_post(ring_reg(r, 12'(4 * k)));
    end

    // random placement writes against random ring states
    state_pct = 30;
    evt_pct = 0;
    slot_pct = 0;
    commit_pct = 0;
    auto_inputs = 1'b1;
    repeat (500) begin
      logic [11:0] a;
      a = ring_reg($urandom_range(3), 12'(4 * $urandom_range(10)));
      wr_post(a, random_data(a), 4'($urandom));
      if ($urandom_range(99) < 40) rd_post(a);
    end
    drain();
    auto_inputs = 1'b0;
    next_cycle();
  endtask

  // Event counters: sums of several sources, saturation and clears
  task automatic test_counters();
    auto_inputs = 1'b0;
    quiet_inputs();
    repeat (3) next_cycle();
    for (int e = 0; e < N_RX_EVT; e++) wr(12'h200 + 12'(4 * e), 32'h1);
    for (int e = 0; e < N_RX_EVT; e++) begin
      for (int s = 0; s < N_RX_EVT_SRC; s++) evt[s][e] = 1'b1;
      next_cycle();
      evt = '0;
      repeat (2) next_cycle();
      rd_expect(12'h200 + 12'(4 * e), 8, $sformatf("counter %0d after eight sources", e));
      for (int s = 0; s < N_RX_EVT_SRC; s += 2) evt[s][e] = 1'b1;
      next_cycle();
      evt = '0;
      repeat (2) next_cycle();
      rd_expect(12'h200 + 12'(4 * e), 12, $sformatf("counter %0d after four more", e));
      wr(12'h200 + 12'(4 * e), 32'h1, 4'b1110);
      rd_expect(12'h200 + 12'(4 * e), 12, "clear without strobe 0");
      wr(12'h200 + 12'(4 * e), 32'h1);
      rd_expect(12'h200 + 12'(4 * e), 0, "cleared");
    end

    // random events with reads and clears
    evt_pct = 25;
    slot_pct = 0;
    commit_pct = 0;
    state_pct = 0;
    auto_inputs = 1'b1;
    repeat (800) begin
      logic [11:0] a;
      a = 12'h200 + 12'(4 * $urandom_range(N_RX_EVT - 1));
      if ($urandom_range(99) < 15) wr_post(a, 32'h1);
      rd_post(a);
    end
    drain();
    auto_inputs = 1'b0;
    evt = '0;
    next_cycle();
  endtask

  // Interrupt status, enable and line
  task automatic test_irq();
    auto_inputs = 1'b0;
    quiet_inputs();
    repeat (3) next_cycle();
    wr(12'h010, 32'hFFFF);
    wr(12'h224, 32'h1);
    wr(12'h014, 32'hFFFF);

    // a header error stops a ring: the bus error bit without the bus error event
    slot_evt.ring_err = 4'b0100;
    next_cycle();
    slot_evt = '0;
    repeat (3) next_cycle();
    rd_expect(12'h010, 32'h1 << BUS_ERR_BIT, "bus error bit from a ring error");
    rd_expect(12'h224, 0, "bus error counter untouched by a ring error");
    expect32("o_irq", 32'(irq), 1);
    wr(12'h010, 32'h1 << BUS_ERR_BIT);
    rd_expect(12'h010, 0, "bus error bit cleared");
    repeat (2) next_cycle();
    expect32("o_irq after the clear", 32'(irq), 0);

    // each slot event, the commit and the lock
    slot_evt.sf_done = 2'b01;
    next_cycle();
    slot_evt.sf_done = 2'b10;
    next_cycle();
    slot_evt = '0;
    slot_evt.prach_slot = 1'b1;
    next_cycle();
    slot_evt = '0;
    commit   = 1'b1;
    next_cycle();
    commit = 1'b0;
    locked = 1'b1;
    next_cycle();
    repeat (2) next_cycle();
    rd_expect(12'h010, 32'h1F << RX_IRQ_SF_DONE0, "slot, commit and lock bits");
    locked = 1'b0;
    wr(12'h010, 32'hFFFF);
    repeat (3) next_cycle();
    rd_expect(12'h010, 0, "a falling lock sets nothing");

    // enable masks the line
    wr(12'h014, 32'h1 << RX_IRQ_PRACH);
    slot_evt.sf_done = 2'b11;
    next_cycle();
    slot_evt = '0;
    repeat (3) next_cycle();
    expect32("o_irq masked", 32'(irq), 0);
    wr(12'h014, 32'h1 << RX_IRQ_SF_DONE1);
    repeat (2) next_cycle();
    expect32("o_irq enabled", 32'(irq), 1);
    wr(12'h010, 32'h1 << RX_IRQ_SF_DONE1, 4'b1101);
    rd_expect(12'h010, 32'h3 << RX_IRQ_SF_DONE0, "W1C honours strobes");
    wr(12'h010, 32'hFFFF);

    // random sources, clears and enables
    wr(12'h014, 32'h0);
    evt_pct = 1;
    slot_pct = 8;
    commit_pct = 4;
    state_pct = 0;
    auto_inputs = 1'b1;
    repeat (600) begin
      int k;
      k = $urandom_range(99);
      if (k < 40) wr_post(12'h010, $urandom, 4'($urandom));
      else if (k < 55) wr_post(12'h014, $urandom);
      rd_post(12'h010);
    end
    drain();
    auto_inputs = 1'b0;
    quiet_inputs();
    next_cycle();
  endtask

  // Back-to-back random traffic on both channels
  bit traffic_on;

  task automatic write_loop();
    while (traffic_on) begin
      logic [11:0] a;
      a = random_addr();
      wr_post(a, random_data(a), ($urandom_range(99) < 70) ? 4'hF : 4'($urandom));
    end
  endtask

  task automatic read_loop();
    while (traffic_on) rd_post(random_addr());
  endtask

  task automatic test_random(int cycles);
    evt_pct = 3;
    slot_pct = 3;
    commit_pct = 2;
    state_pct = 5;
    auto_inputs = 1'b1;
    traffic_on = 1'b1;
    fork
      write_loop();
      read_loop();
      begin
        repeat (cycles) next_cycle();
        traffic_on = 1'b0;
      end
    join
    drain();
    auto_inputs = 1'b0;
    quiet_inputs();
    next_cycle();
  endtask

  // Resets in mid-traffic and an access in the first cycle after reset
  task automatic test_reset();
    auto_inputs = 1'b0;
    quiet_inputs();
    next_cycle();

    // reset with traffic and events running; the loops wait through it
    evt_pct = 10;
    slot_pct = 5;
    commit_pct = 3;
    state_pct = 5;
    auto_inputs = 1'b1;
    traffic_on = 1'b1;
    fork
      write_loop();
      read_loop();
      begin
        for (int k = 0; k < 6; k++) begin
          repeat ($urandom_range(40, 120)) next_cycle();
          @(negedge clk);
          #0.1;
          rst_n = 1'b0;
          repeat ($urandom_range(1, 5)) @(negedge clk);
          #0.1;
          rst_n = 1'b1;
        end
        repeat (60) next_cycle();
        traffic_on = 1'b0;
      end
    join
    drain();
    auto_inputs = 1'b0;
    quiet_inputs();

    // first cycle after reset: offered, refused, accepted in the second
    @(negedge clk);
    #0.1;
    rst_n = 1'b0;
    #0.1;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    repeat (3) next_cycle();
    @(negedge clk);
    #0.1;
    rst_n = 1'b1;
    #0.1;
    awvalid = 1'b1;
    awaddr  = 12'h01C;
    wvalid  = 1'b1;
    wdata   = 32'h2A5;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = 12'h000;
    n_checks++;
    if (awready || wready || arready) fail("ready in the first cycle after reset");
    next_cycle();
    n_checks++;
    if (!(awready && wready && arready))
      fail("offer of the first cycle not accepted in the second");
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    expect32("SFN_INIT in the update cycle", 32'(sfn_init), 32'h2A5);
    n_checks++;
    if (!bvalid) fail("no BVALID in the update cycle after reset");
    next_cycle();
    next_cycle();
    n_checks++;
    if (!rvalid || rdata !== 32'h5442_5258) fail("ID read after reset");
    drain();
    r_data_log.delete();
    b_hs_count = 0;
    r_hs_count = 0;
    wr_posted  = 0;
    rd_posted  = 0;
    rd_expect(12'h01C, 32'h2A5, "SFN_INIT after the first access");
  endtask

  // MAIN
  initial begin
    errors         = 0;
    n_checks       = 0;
    n_read_checks  = 0;
    n_write_checks = 0;
    cyc            = 0;
    n_resets       = 0;
    rst_n          = 1'b0;
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    awaddr         = '0;
    araddr         = '0;
    wdata          = '0;
    wstrb          = '0;
    bready         = 1'b0;
    rready         = 1'b0;
    auto_inputs    = 1'b0;
    traffic_on     = 1'b0;
    upd_due        = 1'b0;
    snap_due       = 1'b0;
    aw_got         = 1'b0;
    w_got          = 1'b0;
    b_hs_count     = 0;
    r_hs_count     = 0;
    wr_posted      = 0;
    rd_posted      = 0;
    evt_pct        = 0;
    slot_pct       = 0;
    commit_pct     = 0;
    state_pct      = 0;
    quiet_inputs();
    build_map();
    model_reset();
    p1 = sample ();
    p2 = sample ();
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("bp=%d", bp_pct)) bp_pct = 30;

    repeat (4) next_cycle();
    @(negedge clk);
    #0.1;
    rst_n = 1'b1;
    #0.1;
    next_cycle();

    case (test_name)
      "map": test_map();
      "shadow": test_shadow();
      "commands": test_commands();
      "rings": test_rings();
      "counters": test_counters();
      "irq": test_irq();
      "random": test_random(20000);
      "reset": test_reset();
      "all": begin
        test_map();
        test_shadow();
        test_commands();
        test_rings();
        test_counters();
        test_irq();
        test_random(5000);
        test_reset();
      end
      default: $fatal(1, "unknown test %0s", test_name);
    endcase
    repeat (4) next_cycle();

    $display("%s: %0d checks, %0d reads and %0d writes checked, %0d resets, %0d cycles", test_name,
             n_checks, n_read_checks, n_write_checks, n_resets, cyc);
    $display("%s: commit in the handshake cycle %0d, in the update cycle %0d, request kept %0d",
             test_name, cov_commit_at_update, cov_commit_at_handshake, cov_set_wins_pend);
    $display("%s: status clear with set %0d, counter clear with increment %0d, small saturated %0d",
             test_name, cov_clear_with_set, cov_cnt_clear_with_inc, cov_small_saturated);
    $display("%s: three or more sources %0d, refused placement %0d, error entries %0d", test_name,
             cov_multi_source, cov_gated_write, cov_error_entry);
    if (n_read_checks < 10 || n_write_checks < 10) fail("too few accesses checked");
    case (test_name)
      "shadow": begin
        if (cov_commit_at_update == 0 || cov_commit_at_handshake == 0 || cov_set_wins_pend == 0)
          fail("commit coincidences not reached");
      end
      "counters": begin
        if (cov_cnt_clear_with_inc == 0 || cov_small_saturated == 0 || cov_multi_source == 0)
          fail("counter cases not reached");
      end
      "irq":   if (cov_clear_with_set == 0) fail("no clear met a set");
      "rings": if (cov_gated_write == 0 || cov_error_entry == 0) fail("ring cases not reached");
      "reset": if (n_resets < 7) fail("too few resets");
      default: begin
      end
    endcase
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #2_000_000;
    $fatal(1, "watchdog at cycle %0d", cyc);
  end

endmodule
