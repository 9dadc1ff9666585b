`timescale 1ns / 1ps

module tb_regs;
  import tba_pkg::*;

  localparam int unsigned SMALL_W = 6;  // counter width of the second register file

  // CLOCK AND DUT
  logic                                        clk;
  logic                                        rst_n;
  logic                                        awvalid;
  logic                                        awready;
  logic      [AXIL_ADDR_W-1:0]                 awaddr;
  logic                                        wvalid;
  logic                                        wready;
  logic      [           31:0]                 wdata;
  logic      [            3:0]                 wstrb;
  logic                                        bvalid;
  logic                                        bready;
  logic      [            1:0]                 bresp;
  logic                                        arvalid;
  logic                                        arready;
  logic      [AXIL_ADDR_W-1:0]                 araddr;
  logic                                        rvalid;
  logic                                        rready;
  logic      [           31:0]                 rdata;
  logic      [            1:0]                 rresp;
  cfg_t                                        cfg;
  tbl_wr_t                                     tbl_wr;
  logic                                        commit;
  logic                                        commit_req;
  logic      [  ADVANCE_W-1:0]                 advance;
  logic      [DESC_LEAD_W-1:0]                 desc_lead;
  logic      [            9:0]                 sfn_init;
  logic                                        relock;
  ring_cfg_t [      N_CAR-1:0]                 ring_cfg;
  logic      [      N_CAR-1:0]                 ring_en;
  logic      [      N_CAR-1:0]                 ring_abort;
  logic      [      N_CAR-1:0][RING_IDX_W-1:0] ring_tail;
  logic      [      N_CAR-1:0]                 ring_tail_wr;
  logic      [      N_CAR-1:0][RING_IDX_W-1:0] ring_head;
  logic      [      N_CAR-1:0][           1:0] ring_state;
  logic                                        locked;
  logic                                        flush_busy;
  cyc_t                                        out_time;
  logic      [           13:0]                 frame_status;
  evt_t      [  N_EVT_SRC-1:0]                 evt;
  meter_t    [      N_ANT-1:0]                 meter;
  logic      [      N_ANT-1:0]                 clr_peak;
  logic      [      N_ANT-1:0]                 clr_clip;
  logic                                        irq;
  logic                                        page_wr_fire;
  logic      [AXIL_ADDR_W-1:0]                 page_wr_addr;
  logic      [           31:0]                 page_wr_data;
  logic      [            3:0]                 page_wr_strb;
  logic                                        page_wr_ok;
  logic      [AXIL_ADDR_W-1:0]                 page_rd_addr;
  logic      [           31:0]                 page_rd_data;
  logic                                        page_rd_hit;
  logic      [            1:0]                 page_irq;

  // outputs of the small-counter copy
  logic                                        s_awready;
  logic                                        s_wready;
  logic                                        s_bvalid;
  logic      [            1:0]                 s_bresp;
  logic                                        s_arready;
  logic                                        s_rvalid;
  logic      [           31:0]                 s_rdata;
  logic      [            1:0]                 s_rresp;

  initial clk = 1'b0;
  always #1 clk = !clk;

  tba_regs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_awprot   (3'b000),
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
      .i_axil_arprot   (3'b000),
      .o_axil_rvalid   (rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (rdata),
      .o_axil_rresp    (rresp),
      .o_cfg           (cfg),
      .o_tbl_wr        (tbl_wr),
      .i_commit        (commit),
      .o_commit_req    (commit_req),
      .o_advance       (advance),
      .o_desc_lead     (desc_lead),
      .o_sfn_init      (sfn_init),
      .o_relock        (relock),
      .o_page_wr_fire  (page_wr_fire),
      .o_page_wr_addr  (page_wr_addr),
      .o_page_wr_data  (page_wr_data),
      .o_page_wr_strb  (page_wr_strb),
      .i_page_wr_ok    (page_wr_ok),
      .o_page_rd_addr  (page_rd_addr),
      .i_page_rd_data  (page_rd_data),
      .i_page_rd_hit   (page_rd_hit),
      .i_page_irq      (page_irq),
      .i_locked        (locked),
      .i_flush_busy    (flush_busy),
      .i_out_time      (out_time),
      .i_frame_status  (frame_status),
      .i_evt           (evt),
      .i_meter         (meter),
      .o_meter_clr_peak(clr_peak),
      .o_meter_clr_clip(clr_clip),
      .o_irq           (irq)
  );

  // ring registers in the page of the register file
  tba_dma_regs u_ring (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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

  /* verilator lint_off PINCONNECTEMPTY */
  tba_regs #(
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
      .o_tbl_wr        (),
      .i_commit        (commit),
      .o_commit_req    (),
      .o_advance       (),
      .o_desc_lead     (),
      .o_sfn_init      (),
      .o_relock        (),
      .o_page_wr_fire  (),
      .o_page_wr_addr  (),
      .o_page_wr_data  (),
      .o_page_wr_strb  (),
      .i_page_wr_ok    (1'b0),
      .o_page_rd_addr  (),
      .i_page_rd_data  ('0),
      .i_page_rd_hit   (1'b0),
      .i_page_irq      ('0),
      .i_locked        (locked),
      .i_flush_busy    (flush_busy),
      .i_out_time      (out_time),
      .i_frame_status  (frame_status),
      .i_evt           (evt),
      .i_meter         (meter),
      .o_meter_clr_peak(),
      .o_meter_clr_clip(),
      .o_irq           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // REGISTER MAP MODEL
  typedef enum int {
    K_RW,         // read back what was written, under the mask
    K_ID,         // read-only constant
    K_IN,         // read-only, follows an input
    K_CTRL,
    K_IRQ,
    K_ADVANCE,
    K_CNT,
    K_METER_CLR,  // read-only value, write of bit 0 clears
    K_RING_CTRL,
    K_RING_TAIL
  } kind_e;

  typedef struct {
    logic [11:0] addr;
    kind_e       kind;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          shadow;
    string       name;
  } reg_t;

  reg_t regs_q[$];
  logic [31:0] model[int];  // expected value of each K_RW register by address
  string test_name;
  longint cyc;
  int errors;
  int n_checks;
  int bp_pct;  // back-pressure percentage on B and R
  longint b_rise_cycle;
  longint r_rise_cycle;
  bit m_pend;  // commit request pending, as the model sees it

  // table load as seen on o_tbl_wr
  localparam int unsigned LOAD_WORDS = 3 * 64;
  localparam int unsigned LOAD_START = 2;  // first word after the commit cycle
  localparam int unsigned HOLD_LAST = LOAD_WORDS;  // table writes held from the commit to k + 192

  typedef struct {
    longint  cycle;
    tbl_wr_t beat;
  } beat_t;

  typedef logic [31:0] load_t[LOAD_WORDS];

  beat_t beats_q[$];
  bit seen_reset;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $error("%s at cycle %0d: %s", test_name, cyc, msg);
  endtask

  task automatic expect32(string what, logic [31:0] got, logic [31:0] exp);
    n_checks++;
    if (got !== exp) fail($sformatf("%s: got %h, expected %h", what, got, exp));
  endtask

  function automatic void add(logic [11:0] addr, kind_e kind, logic [31:0] mask, logic [31:0] reset,
                              bit shadow, string name);
    reg_t r;
    r.addr   = addr;
    r.kind   = kind;
    r.mask   = mask;
    r.reset  = reset;
    r.shadow = shadow;
    r.name   = name;
    regs_q.push_back(r);
  endfunction

  // The map as the register specification lists it
  function automatic void build_map();
    add(12'h000, K_ID, '1, 32'h5442_4131, 0, "ID");
    add(12'h004, K_ID, '1, 32'h0001_0001, 0, "VERSION");
    add(12'h008, K_CTRL, 32'h1, 0, 0, "CTRL");
    add(12'h00C, K_IN, 32'h7, 0, 0, "STATUS");
    add(12'h010, K_IRQ, 32'h1FFFF, 0, 0, "IRQ_STATUS");
    add(12'h014, K_RW, 32'h1FFFF, 0, 0, "IRQ_ENABLE");
    add(12'h018, K_ADVANCE, 32'h7FFFFF, 0, 0, "ADVANCE");
    add(12'h01C, K_RW, 32'h1FFFF, 16384, 0, "DESC_LEAD");
    add(12'h020, K_RW, 32'h3FF, 0, 0, "SFN_INIT");
    add(12'h024, K_IN, '1, 0, 0, "TIME");
    add(12'h028, K_IN, 32'h3FFF, 0, 0, "FRAME_STATUS");
    add(12'h040, K_RW, 32'hFFFFF, 0, 1, "TDD_PATTERN");
    add(12'h044, K_RW, 32'h7FFF, 6592, 1, "DWPTS_NORM");
    add(12'h048, K_RW, 32'h7FFF, 7680, 1, "DWPTS_EXT");
    add(12'h04C, K_RW, 32'h3, 3, 1, "CFR_CTRL");
    add(12'h050, K_RW, 32'hFFFF, 32'h7FFF, 1, "CFR_THRESH0");
    add(12'h054, K_RW, 32'hFFFF, 32'h7FFF, 1, "CFR_THRESH1");
    add(12'h058, K_RW, 32'h7F, 1, 1, "CFR_PULSE_LEN");
    add(12'h05C, K_RW, 32'h1F, 10, 1, "METER_CTRL");
    add(12'h060, K_RW, 32'h3F3F3F3F, 0, 1, "ANT_DELAY");
    add(12'h064, K_RW, 32'hFFFF, 32'h7FFF, 1, "CLIP_LEVEL");
    for (int c = 0; c < 2; c++) begin
      logic [11:0] b;
      b = 12'h080 + 12'(c * 'h40);
      add(b + 12'h00, K_RW, 32'h7F01, 32'h6400, 1, $sformatf("CAR%0d_CTRL", c));
      add(b + 12'h04, K_RW, 32'h3FF, 0, 1, $sformatf("CAR%0d_CP_MASK", c));
      add(b + 12'h08, K_RW, 32'h7FF, 32'(FFT_SHIFT_DEFAULT), 1, $sformatf("CAR%0d_FFT_SHIFT", c));
      add(b + 12'h0C, K_RW, 32'h7F, 0, 1, $sformatf("CAR%0d_WIN_LEN", c));
      add(b + 12'h10, K_RW, '1, 0, 1, $sformatf("CAR%0d_NCO_FREQ", c));
      for (int a = 0; a < 4; a++) begin
        add(b + 12'h14 + 12'(4 * a), K_RW, 32'hFFFF, 32'h8000, 1, $sformatf("CAR%0d_GAIN%0d", c, a
            ));
      end
    end
    for (int c = 0; c < 2; c++) begin
      logic [11:0] b;
      b = 12'h100 + 12'(c * 'h20);
      add(b + 12'h00, K_RW, 32'hFFFFFFC0, 0, 0, $sformatf("RING%0d_BASE_LO", c));
      add(b + 12'h04, K_RW, 32'hFF, 0, 0, $sformatf("RING%0d_BASE_HI", c));
      add(b + 12'h08, K_RW, 32'h7FF, 0, 0, $sformatf("RING%0d_SIZE", c));
      add(b + 12'h0C, K_IN, 32'h3FF, 0, 0, $sformatf("RING%0d_HEAD", c));
      add(b + 12'h10, K_RING_TAIL, 32'h3FF, 0, 0, $sformatf("RING%0d_TAIL", c));
      add(b + 12'h14, K_RING_CTRL, 32'h1, 0, 0, $sformatf("RING%0d_CTRL", c));
      add(b + 12'h18, K_IN, 32'h3, 0, 0, $sformatf("RING%0d_STATUS", c));
    end
    for (int e = 0; e < 13; e++) begin
      add(12'h180 + 12'(4 * e), K_CNT, '1, 0, 0, $sformatf("CNT%0d", e));
    end
    for (int a = 0; a < 4; a++) begin
      logic [11:0] b;
      b = 12'h200 + 12'(a * 'h10);
      add(b + 12'h0, K_IN, '1, 0, 0, $sformatf("METER%0d_POWER_LO", a));
      add(b + 12'h4, K_IN, 32'hFFFF, 0, 0, $sformatf("METER%0d_POWER_HI", a));
      add(b + 12'h8, K_METER_CLR, '1, 0, 0, $sformatf("METER%0d_PEAK", a));
      add(b + 12'hC, K_METER_CLR, '1, 0, 0, $sformatf("METER%0d_CLIP", a));
    end
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 64; i++) begin
        add(12'h400 + 12'(c * 'h100 + 4 * i), K_RW, 32'hFFFF, 0, 1, $sformatf("WIN%0d_%0d", c, i));
      end
    end
    for (int i = 0; i < 64; i++) begin
      add(12'h600 + 12'(4 * i), K_RW, '1, 0, 1, $sformatf("PULSE%0d", i));
    end
  endfunction

  function automatic int find(logic [11:0] addr);
    foreach (regs_q[i]) begin
      if (regs_q[i].addr == {addr[11:2], 2'b00}) return i;
    end
    return -1;
  endfunction

  function automatic void model_reset();
    m_pend = 1'b0;
    model.delete();
    foreach (regs_q[i]) begin
      if (regs_q[i].kind inside {K_RW, K_ADVANCE, K_RING_TAIL, K_RING_CTRL})
        model[regs_q[i].addr] = regs_q[i].reset;
    end
  endfunction

  // Value an input-driven register shows now
  function automatic logic [31:0] input_value(logic [11:0] addr);
    int a;
    if (addr == 12'h00C) return {29'b0, flush_busy, m_pend, locked};
    if (addr == 12'h024) return out_time;
    if (addr == 12'h028) return {18'b0, frame_status};
    if (addr == 12'h10C) return {22'b0, ring_head[0]};
    if (addr == 12'h12C) return {22'b0, ring_head[1]};
    if (addr == 12'h118) return {30'b0, ring_state[0]};
    if (addr == 12'h138) return {30'b0, ring_state[1]};
    if (addr >= 12'h200 && addr < 12'h240) begin
      a = (addr - 12'h200) / 16;
      case (addr[3:2])
        2'd0: return meter[a].power[31:0];
        2'd1: return {16'b0, meter[a].power[47:32]};
        2'd2: return meter[a].peak;
        default: return meter[a].clip;
      endcase
    end
    return 'x;
  endfunction

  // Expected frame bank from the register values, field by field
  function automatic cfg_t cfg_of_model();
    cfg_t c;
    logic [31:0] v;
    c               = '0;
    c.tdd_pattern   = model[12'h040][19:0];
    c.dwpts_norm    = model[12'h044][14:0];
    c.dwpts_ext     = model[12'h048][14:0];
    c.cfr_bypass    = model[12'h04C][1:0];
    c.cfr_thresh[0] = model[12'h050][15:0];
    c.cfr_thresh[1] = model[12'h054][15:0];
    c.cfr_pulse_len = model[12'h058][6:0];
    c.meter_log2    = model[12'h05C][4:0];
    v               = model[12'h060];
    for (int a = 0; a < 4; a++) c.ant_delay[a] = v[8*a+:6];
    c.clip_level = model[12'h064][15:0];
    for (int k = 0; k < 2; k++) begin
      logic [11:0] b;
      b                = 12'h080 + 12'(k * 'h40);
      c.car_en[k]      = model[b][0];
      c.n_rb[k]        = model[b][14:8];
      c.cp_ext_mask[k] = model[b+4][9:0];
      c.fft_shift[k]   = model[b+8][10:0];
      c.win_len[k]     = model[b+12][6:0];
      c.nco_freq[k]    = model[b+16];
      for (int a = 0; a < 4; a++) c.gain[2*a+k] = model[b+20+12'(4*a)][15:0];
    end
    return c;
  endfunction

  // TABLE LOAD MODEL
  function automatic logic [11:0] table_addr(int n);
    int t;
    int i;
    t = n / 64;
    i = n % 64;
    return (t < 2) ? 12'h400 + 12'(t * 'h100 + 4 * i) : 12'h600 + 12'(4 * i);
  endfunction

  // Words of a load: both window tables and the pulse table as the registers hold them
  function automatic load_t table_words();
    load_t words;
    for (int n = 0; n < LOAD_WORDS; n++) words[n] = model[table_addr(n)];
    return words;
  endfunction

  // The next count beats are words 0 to count - 1 of a load, one per cycle
  // from cycle k + LOAD_START
  task automatic check_load(longint k, load_t words, int count = LOAD_WORDS);
    while (cyc < k + LOAD_START + count + 1) next_cycle();
    for (int n = 0; n < count; n++) begin
      beat_t b;
      if (beats_q.size() == 0) begin
        fail($sformatf("load of cycle %0d: word %0d missing", k, n));
        return;
      end
      b = beats_q.pop_front();
      n_checks++;
      if (b.cycle != k + LOAD_START + n || b.beat.id != tbl_id_e'(n / 64) ||
          b.beat.tap != 6'(n % 64) || b.beat.last != (n % 64 == 63) || b.beat.data !== words[n])
        fail($sformatf(
             "load of cycle %0d, word %0d: cycle %0d id %0d tap %0d last %0d data %h, expected cycle %0d data %h",
             k,
             n,
             b.cycle,
             b.beat.id,
             b.beat.tap,
             b.beat.last,
             b.beat.data,
             k + LOAD_START + n,
             words[n]
             ));
    end
  endtask

  task automatic check_no_load(string where);
    n_checks++;
    if (beats_q.size() != 0) begin
      fail($sformatf(
           "%s: %0d table words, the first in cycle %0d", where, beats_q.size(), beats_q[0].cycle));
      beats_q.delete();
    end
  endtask

  // AXI MASTER
  // Every task starts and ends at the check point of a cycle (negedge + 0.2).
  task automatic next_cycle();
    @(negedge clk);
    #0.2;
  endtask

  task automatic maybe_stall();
    while ($urandom_range(99) < bp_pct) next_cycle();
  endtask

  // order: 0 together, 1 AW first, 2 W first; gap in cycles between them
  task automatic axi_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp, input int order = 0, input int gap = 0);
    bit aw_done;
    bit w_done;
    int aw_wait;
    int w_wait;
    aw_wait = (order == 2) ? gap : 0;
    w_wait = (order == 1) ? gap : 0;
    aw_done = 1'b0;
    w_done = 1'b0;
    b_rise_cycle = -1;
    while (!aw_done || !w_done) begin
      awvalid = !aw_done && (aw_wait == 0);
      awaddr  = awvalid ? addr : 'x;
      wvalid  = !w_done && (w_wait == 0);
      wdata   = wvalid ? data : 'x;
      wstrb   = wvalid ? strb : 'x;
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      next_cycle();
      if (bvalid && b_rise_cycle < 0) b_rise_cycle = cyc;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    maybe_stall();
    // B channel
    while (!bvalid) begin
      next_cycle();
    end
    if (b_rise_cycle < 0) b_rise_cycle = cyc;
    bready = 1'b1;
    resp   = bresp;
    next_cycle();
    bready = 1'b0;
  endtask

  task automatic axi_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                          output logic [31:0] small_data);
    bit done;
    done = 1'b0;
    while (!done) begin
      arvalid = 1'b1;
      araddr  = addr;
      if (arready) done = 1'b1;
      next_cycle();
    end
    arvalid = 1'b0;
    araddr  = 'x;
    rready  = 1'b0;
    while (!rvalid) next_cycle();
    r_rise_cycle = cyc;
    maybe_stall();
    rready     = 1'b1;
    data       = rdata;
    resp       = rresp;
    small_data = s_rdata;
    next_cycle();
    rready = 1'b0;
  endtask

  // Write and compare the response
  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                    logic [1:0] exp_resp = 2'b00, int order = -1);
    logic [1:0] resp;
    int o;
    o = (order < 0) ? $urandom_range(2) : order;
    axi_write(addr, data, strb, resp, o, (o == 0) ? 0 : $urandom_range(3));
    n_checks++;
    if (resp !== exp_resp)
      fail($sformatf("write %h: resp %0d, expected %0d", addr, resp, exp_resp));
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data,
                    input logic [1:0] exp_resp = 2'b00);
    logic [ 1:0] resp;
    logic [31:0] small_copy;
    axi_read(addr, data, resp, small_copy);
    n_checks++;
    if (resp !== exp_resp) fail($sformatf("read %h: resp %0d, expected %0d", addr, resp, exp_resp));
  endtask

  // Expected read value of any mapped register under the model
  function automatic logic [31:0] expected(int idx);
    reg_t r;
    r = regs_q[idx];
    case (r.kind)
      K_ID: return r.reset;
      K_IN, K_METER_CLR: return input_value(r.addr);
      K_CTRL: return {31'b0, m_pend};
      K_IRQ: return 'x;
      K_CNT: return 'x;
      default: return model[r.addr];
    endcase
  endfunction

  task automatic check_reg(int idx);
    logic [31:0] v;
    logic [31:0] e;
    rd(regs_q[idx].addr, v);
    e = expected(idx);
    if (!$isunknown(e)) expect32(regs_q[idx].name, v, e);
  endtask

  // Model effect of a write on a plain register
  function automatic void model_write(int idx, logic [31:0] data, logic [3:0] strb);
    logic [31:0] m;
    logic [31:0] v;
    reg_t r;
    r = regs_q[idx];
    for (int b = 0; b < 4; b++) m[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
    case (r.kind)
      K_RW, K_RING_TAIL: model[r.addr] = ((model[r.addr] & ~m) | (data & m)) & r.mask;
      K_ADVANCE: begin
        v = ((model[r.addr] & ~m) | (data & m)) & r.mask;
        model[r.addr] = (v > ADVANCE_MAX) ? ADVANCE_MAX : v;
      end
      K_RING_CTRL: begin
        if (strb[0]) model[r.addr] = {31'b0, data[0]};
      end
      default: begin
      end
    endcase
  endfunction

  // TEST SECTIONS
  task automatic reset_dut(int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    #0.2;
    repeat (cycles) begin
      n_checks++;
      if (awready || wready || arready || bvalid || rvalid) fail("ready or valid high in reset");
      if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid)
        fail("small copy: ready or valid in reset");
      next_cycle();
    end
    @(negedge clk);
    rst_n = 1'b1;
    #0.2;
    model_reset();
  endtask

  // Reset values, access types, strobes and unmapped addresses
  task automatic test_map();
    logic [31:0] v;
    logic [31:0] d;
    logic [ 3:0] s;
    logic [11:0] unmapped[$];
    foreach (regs_q[i]) begin
      logic [31:0] e;
      rd(regs_q[i].addr, v);
      e = (regs_q[i].kind inside {K_IRQ, K_CNT}) ? 32'h0 : expected(i);
      expect32($sformatf("reset %s", regs_q[i].name), v, e);
    end

    // unmapped reads and writes
    unmapped = '{
        12'h02C,
        12'h030,
        12'h03C,
        12'h068,
        12'h07C,
        12'h0A4,
        12'h0BC,
        12'h0E4,
        12'h0FC,
        12'h11C,
        12'h13C,
        12'h140,
        12'h17C,
        12'h1B4,
        12'h1FC,
        12'h240,
        12'h3FC,
        12'h700,
        12'h800,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      rd(unmapped[i], v, AXI_RESP_SLVERR);
      expect32("unmapped read data", v, 0);
      wr(unmapped[i], $urandom, 4'hF, AXI_RESP_SLVERR);
    end

    // every writable register: ones, zeros, random with random strobes
    foreach (regs_q[i]) begin
      if (!(regs_q[i].kind inside {K_RW, K_ADVANCE, K_RING_TAIL, K_RING_CTRL})) continue;
      for (int k = 0; k < 3; k++) begin
        d = (k == 0) ? '1 : (k == 1) ? 32'h0 : $urandom;
        s = (k == 2) ? 4'($urandom) : 4'hF;
        wr(regs_q[i].addr, d, s);
        model_write(i, d, s);
        check_reg(i);
      end
    end

    // read-only registers refuse writes and keep their value
    foreach (regs_q[i]) begin
      if (!(regs_q[i].kind inside {K_ID, K_IN})) continue;
      wr(regs_q[i].addr, $urandom, 4'hF, AXI_RESP_SLVERR);
      check_reg(i);
    end

    // ADVANCE above the limit reads back as the limit
    wr(12'h018, ADVANCE_MAX + 1);
    rd(12'h018, v);
    expect32("ADVANCE clamp", v, ADVANCE_MAX);
    expect32("o_advance", 32'(advance), ADVANCE_MAX);
    wr(12'h018, 32'h7FFFFF);
    rd(12'h018, v);
    expect32("ADVANCE clamp all ones", v, ADVANCE_MAX);
    wr(12'h018, ADVANCE_MAX);
    rd(12'h018, v);
    expect32("ADVANCE at the limit", v, ADVANCE_MAX);
    wr(12'h018, 12345);
    rd(12'h018, v);
    expect32("ADVANCE", v, 12345);
    expect32("o_advance", 32'(advance), 12345);

    // immediate outputs
    wr(12'h01C, 32'h0ABCD);
    expect32("o_desc_lead", 32'(desc_lead), 32'h0ABCD);
    wr(12'h020, 32'h3C5);
    expect32("o_sfn_init", 32'(sfn_init), 32'h3C5);
    wr(12'h100, 32'h1234_5678);
    wr(12'h104, 32'hA5);
    wr(12'h108, 1024);
    wr(12'h120, 32'hFFFF_FFFF);
    wr(12'h124, 32'h5A);
    wr(12'h128, 2);
    expect32("ring0 base lo", ring_cfg[0].base[31:0], 32'h1234_5640);
    expect32("ring0 base hi", 32'(ring_cfg[0].base[39:32]), 32'hA5);
    expect32("ring0 size", 32'(ring_cfg[0].size), 1024);
    expect32("ring1 base lo", ring_cfg[1].base[31:0], 32'hFFFF_FFC0);
    expect32("ring1 base hi", 32'(ring_cfg[1].base[39:32]), 32'h5A);
    expect32("ring1 size", 32'(ring_cfg[1].size), 2);

    // unaligned byte addresses select the same word
    wr(12'h022, 32'h155);
    rd(12'h020, v);
    expect32("SFN_INIT through an unaligned address", v, 32'h155);
    rd(12'h023, v);
    expect32("SFN_INIT read unaligned", v, 32'h155);
  endtask

  // Commands: one-cycle pulses in the cycle the register updates
  task automatic test_commands();
    logic [31:0] v;
    longint seen;

    fork
      begin
        wr(12'h008, 32'h2);
      end
      begin
        seen = -1;
        repeat (40) begin
          next_cycle();
          if (relock && seen >= 0) fail("o_relock longer than one cycle");
          if (relock && seen < 0) seen = cyc;
        end
      end
    join
    if (seen != b_rise_cycle)
      fail($sformatf("o_relock at %0d, BVALID rose at %0d", seen, b_rise_cycle));
    rd(12'h008, v);
    expect32("CTRL reads 0 after relock", v, 0);
    fork
      wr(12'h008, 32'h2, 4'hE);
      begin
        repeat (40) begin
          next_cycle();
          if (relock) fail("o_relock without strobe 0");
        end
      end
    join

    for (int c = 0; c < 2; c++) begin
      logic [11:0] b;
      b = 12'h100 + 12'(c * 'h20);
      fork
        begin
          wr(b + 12'h10, 32'(100 + c));
        end
        begin
          seen = -1;
          repeat (40) begin
            next_cycle();
            if (ring_tail_wr[c]) begin
              if (seen >= 0) fail("tail write pulse longer than one cycle");
              seen = cyc;
              expect32("o_ring_tail at the pulse", 32'(ring_tail[c]), 100 + c);
            end
            if (ring_tail_wr[1-c]) fail("tail pulse of the other ring");
          end
        end
      join
      if (seen != b_rise_cycle)
        fail($sformatf("tail pulse at %0d, BVALID rose at %0d", seen, b_rise_cycle));
      model[b+12'h10] = 32'(100 + c);

      // a strobe on the upper bytes only rings no doorbell
      fork
        wr(b + 12'h10, 32'h0000_0000, 4'hC);
        begin
          repeat (40) begin
            next_cycle();
            if (ring_tail_wr[c]) fail("tail pulse without strobe on the index bytes");
          end
        end
      join

      fork
        wr(b + 12'h14, 32'h3);
        begin
          seen = -1;
          repeat (40) begin
            next_cycle();
            if (ring_abort[c]) begin
              if (seen >= 0) fail("abort pulse longer than one cycle");
              seen = cyc;
            end
          end
        end
      join
      if (seen != b_rise_cycle) fail("abort pulse not in the update cycle");
      expect32("ring enable", 32'(ring_en[c]), 1);
      rd(b + 12'h14, v);
      expect32("RING_CTRL reads the enable only", v, 1);
      wr(b + 12'h14, 32'h0);
      expect32("ring enable off", 32'(ring_en[c]), 0);
    end

    for (int a = 0; a < 4; a++) begin
      fork
        wr(12'h208 + 12'(a * 16), 32'h1);
        begin
          seen = -1;
          repeat (40) begin
            next_cycle();
            if (clr_peak != '0) begin
              if (clr_peak != 4'(1 << a) || seen >= 0) fail("peak clear pulse");
              seen = cyc;
            end
            if (clr_clip != '0) fail("clip clear during a peak clear");
          end
        end
      join
      if (seen != b_rise_cycle) fail("peak clear not in the update cycle");
      fork
        wr(12'h20C + 12'(a * 16), 32'h1);
        begin
          seen = -1;
          repeat (40) begin
            next_cycle();
            if (clr_clip != '0) begin
              if (clr_clip != 4'(1 << a) || seen >= 0) fail("clip clear pulse");
              seen = cyc;
            end
          end
        end
      join
      if (seen != b_rise_cycle) fail("clip clear not in the update cycle");
      // bit 0 clear gives no pulse but still OKAY
      fork
        wr(12'h20C + 12'(a * 16), 32'hFFFF_FFFE);
        begin
          repeat (40) begin
            next_cycle();
            if (clr_clip != '0 || clr_peak != '0) fail("meter clear without bit 0");
          end
        end
      join
    end

    // inputs seen through the read-only registers
    for (int k = 0; k < 20; k++) begin
      int idx;
      out_time     = $urandom;
      frame_status = 14'($urandom);
      ring_head    = {10'($urandom), 10'($urandom)};
      flush_busy   = 1'($urandom);
      for (int a = 0; a < 4; a++) meter[a] = {$urandom, $urandom, $urandom, $urandom};
      for (int c = 0; c < 2; c++) ring_state[c] = 2'($urandom_range(2));
      foreach (regs_q[i]) begin
        if (regs_q[i].kind inside {K_IN, K_METER_CLR}) check_reg(i);
      end
    end
    ring_state = '0;
  endtask

  // Shadow writes reach the frame bank only at a commit
  task automatic drive_commit_at(longint at_cycle);
    while (cyc < at_cycle) next_cycle();
    commit = 1'b1;
    next_cycle();
    commit = 1'b0;
  endtask

  task automatic test_shadow();
    logic [31:0] v;
    logic [31:0] d;
    longint k;
    cfg_t reset_bank;
    reset_bank = cfg;
    expect32("bank at reset equals the register reset values", 32'(cfg == cfg_of_model()), 1);
    // random values into every shadowed register
    foreach (regs_q[i]) begin
      if (!regs_q[i].shadow) continue;
      d = $urandom;
      wr(regs_q[i].addr, d);
      model_write(i, d, 4'hF);
    end
    repeat (5) next_cycle();
    n_checks++;
    if (cfg !== reset_bank) fail("frame bank changed without a commit");
    foreach (regs_q[i]) if (regs_q[i].shadow) check_reg(i);

    // commit request, then a commit pulse
    wr(12'h008, 32'h1);
    m_pend = 1'b1;
    rd(12'h008, v);
    expect32("COMMIT_REQ pending", v, 1);
    rd(12'h00C, v);
    expect32("STATUS commit pending", v & 32'h2, 2);
    expect32("o_commit_req", 32'(commit_req), 1);
    @(negedge clk);
    commit = 1'b1;
    #0.2;
    k = cyc;
    check_no_load("before the first commit");
    n_checks++;
    if (cfg !== reset_bank) fail("frame bank changed in the commit cycle");
    next_cycle();
    commit = 1'b0;
    n_checks++;
    if (cfg !== cfg_of_model()) fail("frame bank after the commit differs from the registers");
    m_pend = 1'b0;
    expect32("o_commit_req cleared", 32'(commit_req), 0);
    rd(12'h010, v);
    expect32("IRQ_COMMIT set", v & (1 << IRQ_COMMIT), 1 << IRQ_COMMIT);
    wr(12'h010, 32'h1FFFF);
    check_load(k, table_words());
  endtask

  // Commit pulse just before and just after the writes, cycle by cycle
  task automatic write_at(longint fire_cycle, logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;
    while (cyc < fire_cycle) next_cycle();
    // both channels in one cycle with ready high: the handshake cycle is fire_cycle
    if (!awready || !wready) fail("channel not idle for a timed write");
    fork
      axi_write(addr, data, 4'hF, resp, 0, 0);
    join_none
  endtask

  task automatic test_commit_edges();
    logic [31:0] v;
    longint k;
    // case 1: COMMIT_REQ handshake in the commit cycle stays pending
    repeat (3) next_cycle();
    k = cyc + 5;
    write_at(k, 12'h008, 32'h1);
    drive_commit_at(k);
    wait fork;
    rd(12'h008, v);
    expect32("COMMIT_REQ written in the commit cycle stays pending", v, 1);
    check_load(k, table_words());

    // case 2: COMMIT_REQ handshake one cycle before the commit is consumed
    k = cyc + 5;
    drive_commit_at(k);  // clears the pending one
    rd(12'h008, v);
    expect32("COMMIT_REQ cleared by the commit", v, 0);
    check_load(k, table_words());
    k = cyc + 5;
    write_at(k - 1, 12'h008, 32'h1);
    drive_commit_at(k);
    wait fork;
    rd(12'h008, v);
    expect32("COMMIT_REQ updated before the commit cycle is consumed", v, 0);
    check_load(k, table_words());

    // case 3: shadow write handshake in the commit cycle misses it
    k = cyc + 5;
    write_at(k, 12'h044, 32'h1111);
    model[12'h044] = 32'h1111;
    drive_commit_at(k);
    wait fork;
    n_checks++;
    if (cfg.dwpts_norm == 15'h1111) fail("shadow write in the commit cycle reached the bank");
    rd(12'h044, v);
    expect32("shadow holds the missed write", v, 32'h1111);
    check_load(k, table_words());

    // case 4: shadow write handshake one cycle before the commit is taken
    k = cyc + 5;
    write_at(k - 1, 12'h048, 32'h2222);
    model[12'h048] = 32'h2222;
    drive_commit_at(k);
    wait fork;
    n_checks++;
    if (cfg.dwpts_ext != 15'h2222) fail("shadow write before the commit cycle missed the bank");
    if (cfg.dwpts_norm != 15'h1111) fail("earlier missed write not taken by the next commit");
    n_checks++;
    if (cfg !== cfg_of_model()) fail("frame bank differs from the registers");
    wr(12'h010, 32'h1FFFF);
    check_load(k, table_words());
  endtask

  // Interrupt status, enable and the interrupt line
  task automatic test_irq();
    logic [31:0] v;
    logic [31:0] exp;
    exp = 0;
    rd(12'h010, v);
    expect32("IRQ_STATUS idle", v, 0);
    // each event bit from a random source
    for (int e = 0; e < 13; e++) begin
      @(negedge clk);
      evt[$urandom_range(8)][e] = 1'b1;
      #0.2;
      next_cycle();
      evt = '0;
      repeat (2) next_cycle();
      rd(12'h010, v);
      exp[e] = 1'b1;
      expect32($sformatf("IRQ_STATUS after event %0d", e), v, exp);
    end
    // locked edge, ring idle edges
    @(negedge clk);
    locked = 1'b1;
    repeat (3) next_cycle();
    exp[IRQ_LOCKED] = 1'b1;
    rd(12'h010, v);
    expect32("IRQ_LOCKED", v, exp);
    wr(12'h010, 32'(1 << IRQ_LOCKED));
    exp[IRQ_LOCKED] = 1'b0;
    rd(12'h010, v);
    expect32("IRQ_LOCKED is an edge", v, exp);
    locked = 1'b0;
    for (int c = 0; c < 2; c++) begin
      @(negedge clk);
      ring_state[c] = RING_RUNNING;
      repeat (2) next_cycle();
      ring_state[c] = RING_IDLE;
      repeat (2) next_cycle();
      rd(12'h010, v);
      expect32("running to idle sets nothing", v, exp);
      ring_state[c] = RING_ABORTING;
      repeat (2) next_cycle();
      ring_state[c] = RING_IDLE;
      repeat (2) next_cycle();
      exp[IRQ_RING0_IDLE+c] = 1'b1;
      rd(12'h010, v);
      expect32("aborting to idle", v, exp);
    end
    // interrupt line follows status and enable, two cycles later
    for (int k = 0; k < 24; k++) begin
      logic [31:0] en;
      en = $urandom & 32'h1FFFF;
      if (k == 0) en = 0;
      if (k == 1) en = ~exp & 32'h1FFFF;
      if (k == 2) en = 32'(1 << IRQ_RING1_IDLE);
      if (k == 3) en = 32'h1FFFF;
      wr(12'h014, en);
      repeat (2) next_cycle();
      expect32("o_irq", 32'(irq), 32'(|(exp & en)));
    end
    // W1C with strobes
    wr(12'h010, 32'hFFFF_FFFF, 4'h1);
    exp &= ~32'hFF;
    rd(12'h010, v);
    expect32("W1C byte 0", v, exp);
    wr(12'h010, 32'h0001_0A00);
    exp &= ~32'h0001_0A00;
    rd(12'h010, v);
    expect32("W1C selected bits", v, exp);
    // a set in the clear cycle wins
    // an event one cycle before the AW and W handshake sets the status at
    // the edge that clears it, and the set wins
    begin
      logic [1:0] resp;
      evt[3].pulse_err = 1'b1;
      next_cycle();
      evt = '0;
      axi_write(12'h010, 32'h1FFFF, 4'hF, resp, 0, 0);
    end
    rd(12'h010, v);
    expect32("event in the clear cycle stays", v, 32'(1 << 6));
    // one cycle earlier it is set first and then cleared
    begin
      logic [1:0] resp;
      evt[3].pulse_err = 1'b1;
      next_cycle();
      evt = '0;
      next_cycle();
      axi_write(12'h010, 32'h1FFFF, 4'hF, resp, 0, 0);
    end
    rd(12'h010, v);
    expect32("event before the clear cycle is cleared", v, 0);
    wr(12'h010, 32'h1FFFF);
    rd(12'h010, v);
    expect32("cleared", v, 0);
    wr(12'h014, 32'h0);
  endtask

  // Counters: sums of sources, clears and saturation
  task automatic test_counters();
    longint count[13];
    longint small_count[13];
    logic [31:0] v;
    logic [31:0] sv;
    logic [1:0] resp;
    for (int e = 0; e < 13; e++) begin
      count[e] = 0;
      small_count[e] = 0;
    end
    // random events for a while, then read every counter
    for (int round = 0; round < 4; round++) begin
      int density;
      density = (round == 3) ? 100 : 20 + 20 * round;
      repeat (300) begin
        @(negedge clk);
        for (int s = 0; s < N_EVT_SRC; s++) begin
          for (int e = 0; e < 13; e++) evt[s][e] = ($urandom_range(99) < density);
        end
        for (int e = 0; e < 13; e++) begin
          int n;
          n = 0;
          for (int s = 0; s < N_EVT_SRC; s++) n += evt[s][e];
          count[e] += n;
          small_count[e] = (small_count[e] + n > 63) ? 63 : small_count[e] + n;
        end
        #0.2;
      end
      @(negedge clk);
      evt = '0;
      #0.2;
      repeat (3) next_cycle();
      for (int e = 0; e < 13; e++) begin
        axi_read(12'h180 + 12'(4 * e), v, resp, sv);
        expect32($sformatf("counter %0d", e), v, 32'(count[e]));
        expect32($sformatf("small counter %0d", e), sv, 32'(small_count[e]));
      end
    end
    // clear with bit 0 only
    wr(12'h180, 32'hFFFF_FFFE);
    rd(12'h180, v);
    expect32("no clear without bit 0", v, 32'(count[0]));
    wr(12'h180, 32'h1, 4'h2);
    rd(12'h180, v);
    expect32("no clear without strobe 0", v, 32'(count[0]));
    for (int e = 0; e < 13; e++) begin
      wr(12'h180 + 12'(4 * e), 32'h1);
      rd(12'h180 + 12'(4 * e), v);
      expect32("cleared counter", v, 0);
    end
    // an increment in the clear cycle stays: events two cycles before the update
    // events one cycle before the handshake are added at the clearing edge
    for (int s = 0; s < 7; s++) evt[s].late_sym = 1'b1;
    next_cycle();
    evt = '0;
    axi_write(12'h180 + 12'(4 * 5), 32'h1, 4'hF, resp, 0, 0);
    rd(12'h180 + 12'(4 * 5), v);
    expect32("increment in the clear cycle kept", v, 7);
    // events two cycles before are cleared
    for (int s = 0; s < 3; s++) evt[s].late_sym = 1'b1;
    next_cycle();
    evt = '0;
    next_cycle();
    axi_write(12'h180 + 12'(4 * 5), 32'h1, 4'hF, resp, 0, 0);
    rd(12'h180 + 12'(4 * 5), v);
    expect32("increment before the clear cycle cleared", v, 0);
    wr(12'h180 + 12'(4 * 5), 32'h1);
    // the small copy saturates and a clear restarts it
    for (int e = 0; e < 13; e++) begin
      axi_read(12'h180 + 12'(4 * e), v, resp, sv);
      expect32("small counter cleared", sv, 0);
    end
    @(negedge clk);
    evt = '1;
    #0.2;
    repeat (20) next_cycle();
    @(negedge clk);
    evt = '0;
    #0.2;
    repeat (3) next_cycle();
    for (int e = 0; e < 13; e++) begin
      axi_read(12'h180 + 12'(4 * e), v, resp, sv);
      expect32("small counter saturated", sv, 63);
      expect32("counter", v, 9 * 21);
    end
    for (int e = 0; e < 13; e++) wr(12'h180 + 12'(4 * e), 32'h1);
  endtask

  // Random traffic on the plain registers with every channel order and back-pressure
  task automatic test_random();
    logic [31:0] v;
    for (int k = 0; k < 1500; k++) begin
      int idx;
      idx = $urandom_range(regs_q.size() - 1);
      if (regs_q[idx].kind inside {K_RW, K_ADVANCE, K_RING_TAIL, K_RING_CTRL} && $urandom_range(
              1
          )) begin
        logic [31:0] d;
        logic [ 3:0] s;
        d = $urandom;
        s = 4'($urandom);
        wr(regs_q[idx].addr, d, s, 2'b00, $urandom_range(2));
        model_write(idx, d, s);
      end else if (regs_q[idx].kind inside {K_RW, K_ADVANCE, K_RING_TAIL, K_RING_CTRL, K_ID, K_IN}) begin
        check_reg(idx);
      end
    end
  endtask

  // Reset in mid-traffic and an access in the first cycle after reset
  task automatic test_reset();
    logic [31:0] v;
    logic [ 1:0] resp;
    logic [31:0] sv;
    wr(12'h020, 32'h2AA);
    wr(12'h008, 32'h1);
    // write with W waiting, then reset
    fork
      begin
        axi_write(12'h014, 32'h1FFFF, 4'hF, resp, 1, 20);
      end
      begin
        repeat (3) next_cycle();
        reset_dut(3);
      end
    join_any
    disable fork;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    // first cycle after reset: AR and AW/W valid at once
    fork
      begin
        axi_read(12'h020, v, resp, sv);
        expect32("SFN_INIT after reset", v, 0);
      end
      begin
        axi_write(12'h01C, 32'h777, 4'hF, resp, 0, 0);
        n_checks++;
        if (resp !== 2'b00) fail("write after reset");
      end
    join
    rd(12'h01C, v);
    expect32("write in the first cycle after reset", v, 32'h777);
    model[12'h01C] = 32'h777;
    rd(12'h014, v);
    expect32("IRQ_ENABLE untouched by the write cut by reset", v, 0);
    rd(12'h008, v);
    expect32("COMMIT_REQ reset", v, 0);
    // read cut by a reset
    fork
      begin
        axi_read(12'h01C, v, resp, sv);
      end
      begin
        next_cycle();
        reset_dut(2);
      end
    join_any
    disable fork;
    arvalid = 1'b0;
    rready  = 1'b0;
    bready  = 1'b0;
    repeat (3) next_cycle();
    n_checks++;
    if (rvalid) fail("read response survives reset");
    rd(12'h01C, v);
    expect32("DESC_LEAD reset", v, 16384);
  endtask

  // TABLE LOAD TESTS
  task automatic fill_tables(int percent, bit random_strobes);
    logic [31:0] d;
    logic [ 3:0] s;
    for (int n = 0; n < LOAD_WORDS; n++) begin
      if ($urandom_range(99) >= percent) continue;
      d = $urandom;
      s = random_strobes ? 4'($urandom) : 4'hF;
      wr(table_addr(n), d, s);
      model_write(find(table_addr(n)), d, s);
    end
  endtask

  // A load after each commit, and commits that restart a running load
  task automatic test_load();
    load_t words;
    longint k;
    longint k2;
    int restart[$];
    for (int round = 0; round < 3; round++) begin
      fill_tables((round == 0) ? 100 : 10, round == 2);
      words = table_words();
      k = cyc + 3;
      drive_commit_at(k);
      // reads during the load return the shadow
      for (int j = 0; j < 4; j++) check_reg(find(table_addr($urandom_range(LOAD_WORDS - 1))));
      check_load(k, words);
      repeat (20) next_cycle();
      check_no_load("after a load");
    end

    // second commit after 1, some, 191, 192 and 193 cycles
    restart = '{1, 0, LOAD_WORDS - 1, LOAD_WORDS, LOAD_WORDS + 1};
    restart[1] = 2 + $urandom_range(LOAD_WORDS - 4);
    foreach (restart[j]) begin
      fill_tables(5, 1'b0);
      words = table_words();
      k = cyc + 3;
      drive_commit_at(k);
      k2 = k + restart[j];
      drive_commit_at(k2);
      check_load(k, words, (restart[j] < LOAD_WORDS) ? restart[j] : LOAD_WORDS);
      check_load(k2, words);
      repeat (20) next_cycle();
      check_no_load("after a restarted load");
    end
    wr(12'h010, 32'h1FFFF);
  endtask

  // Table writes that meet a load wait until it ends, other writes do not
  task automatic test_load_write();
    int saved_bp;
    int offsets  [$];
    saved_bp = bp_pct;
    bp_pct   = 0;
    fill_tables(100, 1'b0);
    offsets = '{-2, -1, 0, 1, 2, 0, HOLD_LAST - 1, HOLD_LAST, HOLD_LAST + 1, HOLD_LAST + 2};
    offsets[5] = 3 + $urandom_range(HOLD_LAST - 6);

    // both channels in one handshake cycle h, commit in cycle k
    foreach (offsets[j]) begin
      load_t words;
      logic [31:0] d;
      logic [31:0] v;
      longint k;
      longint h;
      longint exp_b;
      int n;
      n = $urandom_range(LOAD_WORDS - 1);
      d = $urandom;
      words = table_words();
      k = cyc + 5;
      h = k + offsets[j];
      if (offsets[j] <= 0) begin
        write_at(h, table_addr(n), d);
        drive_commit_at(k);
      end else begin
        drive_commit_at(k);
        write_at(h, table_addr(n), d);
      end
      wait fork;
      model_write(find(table_addr(n)), d, 4'hF);
      if (offsets[j] < 0) words[n] = model[table_addr(n)];
      exp_b = (offsets[j] >= 0 && offsets[j] <= HOLD_LAST) ? k + HOLD_LAST + 2 : h + 1;
      n_checks++;
      if (b_rise_cycle != exp_b)
        fail($sformatf(
             "table write at commit offset %0d: BVALID in cycle %0d, expected %0d",
             offsets[j],
             b_rise_cycle,
             exp_b
             ));
      check_load(k, words);
      rd(table_addr(n), v);
      expect32("table write after the load", v, model[table_addr(n)]);
      check_no_load("after a load with a table write");
    end

    // AW and W apart inside the load, and a read of the held word
    begin
      load_t words;
      logic [31:0] d;
      logic [31:0] v;
      logic [1:0] resp;
      longint k;
      int n;
      n = $urandom_range(LOAD_WORDS - 1);
      d = $urandom;
      words = table_words();
      k = cyc + 5;
      drive_commit_at(k);
      fork
        begin
          while (cyc < k + 10) next_cycle();
          axi_write(table_addr(n), d, 4'hF, resp, 1, 10);
          n_checks++;
          if (resp !== AXI_RESP_OKAY) fail("held table write response");
          n_checks++;
          if (b_rise_cycle != k + HOLD_LAST + 2) fail("held table write with AW first");
        end
        begin
          while (cyc < k + 40) next_cycle();
          rd(table_addr(n), v);
          expect32("held word reads the old value during the load", v, model[table_addr(n)]);
        end
      join
      model_write(find(table_addr(n)), d, 4'hF);
      check_load(k, words);
      rd(table_addr(n), v);
      expect32("held word after the load", v, model[table_addr(n)]);
    end

    // a shadow register write inside the load is not held
    begin
      load_t words;
      logic [31:0] v;
      longint k;
      longint h;
      words = table_words();
      k = cyc + 5;
      drive_commit_at(k);
      h = k + 30;
      write_at(h, 12'h044, 32'h0ABC);
      wait fork;
      model[12'h044] = 32'h0ABC;
      n_checks++;
      if (b_rise_cycle != h + 1) fail("shadow register write held by the load");
      rd(12'h044, v);
      expect32("shadow register written during the load", v, 32'h0ABC);
      check_load(k, words);
    end
    wr(12'h010, 32'h1FFFF);
    bp_pct = saved_bp;
  endtask

  // Reset in mid-load, then a read, a table write and a commit in the first cycle after reset
  task automatic test_load_reset();
    load_t words;
    logic [31:0] v;
    logic [31:0] sv;
    logic [31:0] d;
    logic [1:0] wresp;
    logic [1:0] rresp_got;
    longint k;
    longint r;
    longint r1;
    longint b_cycle;
    int saved_bp;
    int n_read;
    int n_write;
    saved_bp = bp_pct;
    bp_pct   = 0;
    fill_tables(100, 1'b0);
    words = table_words();
    k = cyc + 3;
    drive_commit_at(k);
    while (cyc < k + 20 + $urandom_range(150)) next_cycle();
    r = cyc + 1;
    reset_dut(3);
    r1 = cyc;
    check_load(k, words, int'(r - k - 1));

    n_read  = $urandom_range(LOAD_WORDS - 1);
    n_write = $urandom_range(LOAD_WORDS - 1);
    d       = $urandom;
    fork
      begin
        axi_read(table_addr(n_read), v, rresp_got, sv);
        expect32("table word after reset", v, 0);
        expect32("table read response after reset", 32'(rresp_got), 0);
      end
      begin
        axi_write(table_addr(n_write), d, 4'hF, wresp, 0, 0);
        b_cycle = b_rise_cycle;
      end
      begin
        commit = 1'b1;
        next_cycle();
        commit = 1'b0;
      end
    join
    expect32("table write response after reset", 32'(wresp), 0);
    // the readies are low in r1, so the write is taken in r1 + 1 and then held by the load
    n_checks++;
    if (b_cycle != r1 + HOLD_LAST + 2)
      fail($sformatf(
           "table write after reset: BVALID in cycle %0d, expected %0d", b_cycle, r1 + HOLD_LAST + 2
           ));
    words = table_words();
    check_load(r1, words);
    model_write(find(table_addr(n_write)), d, 4'hF);
    rd(table_addr(n_write), v);
    expect32("table write after reset", v, model[table_addr(n_write)]);
    repeat (20) next_cycle();
    check_no_load("after the load that followed reset");

    // the next commit sends it
    words = table_words();
    k = cyc + 3;
    drive_commit_at(k);
    check_load(k, words);
    wr(12'h010, 32'h1FFFF);
    bp_pct = saved_bp;
  endtask

  // RESTARTED LOAD AND WRITES BEHIND A HELD ONE
  localparam longint HELD_UPDATE = LOAD_WORDS + 2;  // commit to the update of a held table write

  typedef struct {
    longint cycle;
    int     ring;
    int     tail;
  } doorbell_t;

  doorbell_t doorbells_q[$];

  // Doorbell pulses with the tail index on the port
  always @(negedge clk) begin
    #0.3;
    for (int c = 0; c < N_CAR; c++) begin
      if (rst_n && ring_tail_wr[c]) begin
        doorbell_t p;
        p.cycle = cyc;
        p.ring  = c;
        p.tail  = int'(ring_tail[c]);
        doorbells_q.push_back(p);
      end
    end
  end

  // Response cycles and codes of the timed writes below
  longint timed_b[2];
  logic [1:0] timed_resp[2];

  // Write with AW and W valid in cycle h, which must find both readies high,
  // so that its handshake cycle is h
  task automatic timed_write(int slot, longint h, logic [11:0] addr, logic [31:0] data);
    while (cyc < h) next_cycle();
    n_checks++;
    if (!awready || !wready) fail($sformatf("channels busy at the timed write of cycle %0d", h));
    axi_write(addr, data, 4'hF, timed_resp[slot], 0, 0);
    timed_b[slot] = b_rise_cycle;
  endtask

  // Read with its AR handshake in cycle c; the value is taken in c + 1
  task automatic timed_read(longint c, logic [11:0] addr, string what, logic [31:0] exp);
    logic [31:0] v;
    logic [ 1:0] resp;
    logic [31:0] small_copy;
    while (cyc < c) next_cycle();
    n_checks++;
    if (!arready) fail($sformatf("read channel busy at cycle %0d", c));
    axi_read(addr, v, resp, small_copy);
    expect32($sformatf("%s (AR in cycle %0d)", what, c), v, exp);
    expect32("table read response", 32'(resp), 32'(AXI_RESP_OKAY));
  endtask

  // A table write held across a restarted load: commit in k, a second one
  // in k2 = k + restart, the table write's handshake in h. Every load sends
  // the table registers as they read in its own commit cycle, and the frame
  // bank of each commit takes the shadow of that cycle.
  task automatic test_load_restart_write();
    int saved_bp;
    saved_bp = bp_pct;
    bp_pct   = 0;
    fill_tables(100, 1'b0);
    for (int j = 0; j < 9; j++) begin
      load_t       words_first;
      load_t       words_second;
      cfg_t        bank_first;
      cfg_t        bank_second;
      longint      k;
      longint      k2;
      longint      k3;
      longint      h;
      longint      reg_at;  // handshake of a non-table shadow write, or -1
      int          restart;
      int          n;
      logic [31:0] d;
      logic [31:0] reg_data;
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] thresh_data;
      load_t       words_next;
      bit          held;

      fill_tables(5, 1'b0);
      thresh_data = $urandom;
      wr(12'h050, thresh_data);
      model_write(find(12'h050), thresh_data, 4'hF);
      k = cyc + 8;
      case (j)
        0, 1: restart = 1;
        5, 6: restart = LOAD_WORDS;
        default: restart = 4 + $urandom_range(LOAD_WORDS - 8);
      endcase
      k2 = k + restart;
      reg_at = -1;
      case (j)
        0: h = k;  // in the first commit cycle
        1: h = k2;  // in the second commit cycle, one cycle later
        2: begin
          h = k + 3 + $urandom_range(restart - 4);  // between the commits, behind a shadow write
          reg_at = k + 1;
        end
        3: h = k2;
        4: begin
          h = k2 + 1 + $urandom_range(LOAD_WORDS - 2);  // inside the restarted load
          reg_at = k2 - 1;
        end
        5: h = k + LOAD_WORDS - 1;  // last cycle before the second commit
        6: begin
          h = k2 + LOAD_WORDS;  // last cycle of the restarted hold
          reg_at = k2 - 1;
        end
        7: h = k - 1;  // update in k, so in both loads
        default: begin
          h = k + 1 + $urandom_range(restart - 1);
        end
      endcase
      held = (h >= k);
      n = $urandom_range(LOAD_WORDS - 1);
      d = $urandom;
      reg_data = $urandom;
      old_value = model[table_addr(n)];
      new_value = d & regs_q[find(table_addr(n))].mask;
      for (int slot = 0; slot < 2; slot++) timed_b[slot] = -1;
      doorbells_q.delete();

      // the writes, a read inside the restarted load and one at the update edge
      fork
        begin
          if (reg_at >= 0) timed_write(1, reg_at, 12'h054, reg_data);
          timed_write(0, h, table_addr(n), d);
        end
        begin
          longint rd_at;
          if (held) begin
            rd_at = (h > k2) ? h + 2 : k2 + 2 + $urandom_range(100);
            if (rd_at <= k2 + 180)
              timed_read(rd_at, table_addr(n), "held word inside the restarted load", old_value);
            if (j % 2 == 0)
              timed_read(k2 + HELD_UPDATE - 2, table_addr(n), "held word in the last load cycle",
                         old_value);
            else
              timed_read(k2 + HELD_UPDATE - 1, table_addr(n), "held word in its update cycle",
                         new_value);
          end
        end
      join_none

      // both commits, with the frame bank read right after each
      if (h < k) begin
        while (cyc < h + 1) next_cycle();
        model_write(find(table_addr(n)), d, 4'hF);
      end
      words_first = table_words();
      bank_first  = cfg_of_model();
      drive_commit_at(k);
      n_checks++;
      if (cfg !== bank_first) fail($sformatf("case %0d: frame bank after the first commit", j));
      if (reg_at >= 0) begin
        while (cyc < reg_at + 1) next_cycle();
        model_write(find(12'h054), reg_data, 4'hF);
      end
      words_second = table_words();
      bank_second  = cfg_of_model();
      drive_commit_at(k2);
      n_checks++;
      if (cfg !== bank_second) fail($sformatf("case %0d: frame bank after the restart", j));
      if (reg_at >= 0 && cfg.cfr_thresh[1] != reg_data[15:0])
        fail($sformatf("case %0d: shadow write of cycle %0d missed the restart", j, reg_at + 1));
      wait fork;

      // the held write takes effect after the restarted load, never before
      n_checks++;
      if (timed_resp[0] !== AXI_RESP_OKAY) fail($sformatf("case %0d: table write response", j));
      n_checks++;
      if (held && timed_b[0] != k2 + HELD_UPDATE)
        fail($sformatf(
             "case %0d: table write of cycle %0d (commits %0d, %0d) updated in %0d, expected %0d",
             j,
             h,
             k,
             k2,
             timed_b[0],
             k2 + HELD_UPDATE
             ));
      if (!held && timed_b[0] != h + 1)
        fail($sformatf("case %0d: table write before the commit updated in %0d", j, timed_b[0]));
      if (reg_at >= 0 && timed_b[1] != reg_at + 1)
        fail($sformatf("case %0d: shadow write held by the load", j));
      if (held) model_write(find(table_addr(n)), d, 4'hF);
      check_load(k, words_first, (restart < LOAD_WORDS) ? restart : LOAD_WORDS);
      check_load(k2, words_second);
      repeat (4) next_cycle();
      check_no_load("after a restarted load");
      n_checks++;
      if (doorbells_q.size() != 0) fail("doorbell pulse without a doorbell write");

      // the next commit sends the held write
      k3 = cyc + 3;
      drive_commit_at(k3);
      words_next = table_words();
      check_load(k3, words_next);
      n_checks++;
      if (held && (words_second[n] !== old_value || words_next[n] !== new_value))
        fail($sformatf("case %0d: word %0d not taken by the load after the held write", j, n));
      if (!held && (words_first[n] !== new_value || words_second[n] !== new_value))
        fail($sformatf("case %0d: write updated in the commit cycle missing from a load", j));
    end
    wr(12'h010, 32'h1FFFF);
    bp_pct = saved_bp;
  endtask

  // Two writes issued back to back: the second one's AW and W are valid
  // from the cycle after the first one's handshake, and BREADY stays high.
  // Records the handshake and response cycles of both.
  longint pair_aw[2];
  longint pair_w[2];
  longint pair_b[2];
  logic [1:0] pair_resp[2];

  task automatic write_pair(longint h, logic [11:0] addr_first, logic [31:0] data_first,
                            logic [11:0] addr_second, logic [31:0] data_second);
    int aw_next;
    int w_next;
    int b_next;
    logic [11:0] addrs[2];
    logic [31:0] datas[2];
    addrs = '{addr_first, addr_second};
    datas = '{data_first, data_second};
    aw_next = 0;
    w_next = 0;
    b_next = 0;
    while (cyc < h) next_cycle();
    n_checks++;
    if (!awready || !wready) fail($sformatf("channels busy at the write pair of cycle %0d", h));
    bready = 1'b1;
    while (b_next < 2) begin
      awvalid = aw_next < 2;
      awaddr  = awvalid ? addrs[aw_next] : 'x;
      wvalid  = w_next < 2;
      wdata   = wvalid ? datas[w_next] : 'x;
      wstrb   = wvalid ? 4'hF : 'x;
      if (bvalid) begin
        pair_b[b_next] = cyc;
        pair_resp[b_next] = bresp;
        b_next++;
      end
      if (awvalid && awready) begin
        pair_aw[aw_next] = cyc;
        aw_next++;
      end
      if (wvalid && wready) begin
        pair_w[w_next] = cyc;
        w_next++;
      end
      if (cyc > h + 4 * LOAD_WORDS) begin
        fail("write pair not served");
        break;
      end
      next_cycle();
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
  endtask

  // A doorbell written right behind a table write held by a load waits for
  // it. Case 0 has no load, cases 1 to 4 meet one load, case 5 a restarted one.
  task automatic test_load_doorbell();
    int saved_bp;
    saved_bp = bp_pct;
    bp_pct   = 0;
    fill_tables(100, 1'b0);
    for (int j = 0; j < 6; j++) begin
      load_t       words;
      longint      k;
      longint      k2;  // commit the held write waits for
      longint      h;
      longint      pulse;
      longint      served;
      int          ring;
      int          n;
      int          tail;
      logic [11:0] tail_addr;
      logic [31:0] d;
      logic [31:0] v;

      ring = j % N_CAR;
      tail_addr = 12'h110 + 12'(ring * 'h20);
      tail = $urandom_range(1023);
      if (tail == int'(model[tail_addr])) tail = (tail + 1) % 1024;
      n = $urandom_range(LOAD_WORDS - 1);
      d = $urandom;
      words = table_words();
      doorbells_q.delete();
      k = cyc + 6;
      k2 = k;
      case (j)
        0: h = k;  // no commit in this case
        1: h = k;
        2: h = k + 1 + $urandom_range(LOAD_WORDS - 2);
        3: h = k + LOAD_WORDS;
        4: h = k + LOAD_WORDS - 1;
        default: begin
          h  = k + 10;
          k2 = k + 20 + $urandom_range(LOAD_WORDS - 20);
        end
      endcase
      fork
        write_pair(h, table_addr(n), d, tail_addr, 32'(tail));
      join_none
      if (j > 0) drive_commit_at(k);
      if (k2 != k) drive_commit_at(k2);
      wait fork;
      model_write(find(table_addr(n)), d, 4'hF);
      model_write(find(tail_addr), 32'(tail), 4'hF);

      // order: table write served, then the doorbell's handshakes, then its pulse and response
      n_checks++;
      if (pair_resp[0] !== AXI_RESP_OKAY || pair_resp[1] !== AXI_RESP_OKAY)
        fail($sformatf("case %0d: responses %0d and %0d", j, pair_resp[0], pair_resp[1]));
      served = (j == 0) ? h + 1 : k2 + HELD_UPDATE;
      n_checks++;
      if (pair_b[0] != served)
        fail($sformatf("case %0d: table write updated in %0d, expected %0d", j, pair_b[0], served));
      n_checks++;
      if (pair_aw[1] <= pair_b[0] || pair_w[1] <= pair_b[0])
        fail($sformatf(
             "case %0d: doorbell AW in %0d and W in %0d, before the held write's response in %0d",
             j,
             pair_aw[1],
             pair_w[1],
             pair_b[0]
             ));
      n_checks++;
      if (doorbells_q.size() != 1) begin
        fail($sformatf("case %0d: %0d doorbell pulses", j, doorbells_q.size()));
      end else begin
        pulse = doorbells_q[0].cycle;
        if (doorbells_q[0].ring != ring || doorbells_q[0].tail != tail)
          fail($sformatf(
               "case %0d: doorbell of ring %0d tail %0d, expected ring %0d tail %0d",
               j,
               doorbells_q[0].ring,
               doorbells_q[0].tail,
               ring,
               tail
               ));
        // the pulse is in the doorbell's update cycle, the cycle after its later handshake
        if (pulse != pair_b[1] || pulse != 1 + ((pair_aw[1] > pair_w[1]) ? pair_aw[1] : pair_w[1]))
          fail($sformatf(
               "case %0d: doorbell pulse in %0d, response in %0d, handshakes in %0d and %0d",
               j,
               pulse,
               pair_b[1],
               pair_aw[1],
               pair_w[1]
               ));
        // one cycle for the readies after the held write's response, one to the update
        if (pulse <= served || pulse > served + 2)
          fail($sformatf(
               "case %0d: doorbell pulse in %0d, held write served in %0d, bound %0d",
               j,
               pulse,
               served,
               served + 2
               ));
        if (j == 0)
          $display("%s case 0: no load, table write handshake %0d and update %0d, doorbell pulse %0d",
                   test_name, h, served, pulse);
        else
          $display(
              "%s case %0d: commit %0d, table write handshake %0d and update %0d, doorbell pulse %0d (commit + %0d)",
              test_name, j, k2, h, served, pulse, pulse - k2);
      end
      rd(tail_addr, v);
      expect32("tail after the doorbell", v, model[tail_addr]);
      rd(table_addr(n), v);
      expect32("table word after the doorbell", v, model[table_addr(n)]);
      if (j > 0) begin
        check_load(k, words, (k2 - k < LOAD_WORDS && k2 != k) ? int'(k2 - k) : LOAD_WORDS);
        if (k2 != k) check_load(k2, words);
      end
      check_no_load("after the doorbell case");
    end
    wr(12'h010, 32'h1FFFF);
    bp_pct = saved_bp;
  endtask

  // Table words on o_tbl_wr, known from the first reset on
  always @(negedge clk) begin
    #0.3;
    if (seen_reset && $isunknown(tbl_wr)) begin
      fail("o_tbl_wr unknown");
    end else if (tbl_wr.valid) begin
      beat_t b;
      b.cycle = cyc;
      b.beat  = tbl_wr;
      beats_q.push_back(b);
    end
    if (!rst_n) seen_reset = 1'b1;
  end

  // Handshake outputs of both copies agree
  always @(negedge clk) begin
    #0.3;
    if ({awready, wready, bvalid, arready, rvalid} !== {s_awready, s_wready, s_bvalid, s_arready, s_rvalid}) begin
      fail("copies disagree on handshakes");
    end
  end

  // AXI-Lite rules seen from the master side
  logic prev_bvalid;
  logic prev_bready;
  logic prev_rvalid;
  logic prev_rready;
  logic [31:0] prev_rdata;
  always @(negedge clk) begin
    #0.3;
    if (rst_n) begin
      if (bvalid && (awready || wready)) fail("write accepted while a response is pending");
      if (prev_bvalid && !prev_bready && !bvalid) fail("BVALID dropped without BREADY");
      if (prev_rvalid && !prev_rready && (!rvalid || rdata !== prev_rdata))
        fail("R changed without RREADY");
    end
    prev_bvalid = bvalid;
    prev_bready = bready;
    prev_rvalid = rvalid;
    prev_rready = rready;
    prev_rdata  = rdata;
  end

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("BP=%d", bp_pct)) bp_pct = 30;
    errors       = 0;
    seen_reset   = 1'b0;
    n_checks     = 0;
    cyc          = 0;
    rst_n        = 1'b0;
    awvalid      = 1'b0;
    wvalid       = 1'b0;
    bready       = 1'b0;
    arvalid      = 1'b0;
    rready       = 1'b0;
    awaddr       = '0;
    wdata        = '0;
    wstrb        = '0;
    araddr       = '0;
    commit       = 1'b0;
    ring_head    = '0;
    ring_state   = '0;
    locked       = 1'b0;
    flush_busy   = 1'b0;
    out_time     = 32'h1234_5678;
    frame_status = 14'h2ABC;
    evt          = '0;
    for (int a = 0; a < 4; a++) meter[a] = {48'h0000_1111_2222 + 48'(a), 32'(a), 32'(10 + a)};
    build_map();
    reset_dut(5);

    if (test_name == "all" || test_name == "map") begin
      reset_dut(3);
      test_map();
    end
    if (test_name == "all" || test_name == "commands") begin
      reset_dut(3);
      test_commands();
    end
    if (test_name == "all" || test_name == "shadow") begin
      reset_dut(3);
      test_shadow();
      test_commit_edges();
    end
    if (test_name == "all" || test_name == "irq") begin
      reset_dut(3);
      test_irq();
    end
    if (test_name == "all" || test_name == "counters") begin
      reset_dut(3);
      test_counters();
    end
    if (test_name == "all" || test_name == "random") begin
      reset_dut(3);
      test_random();
    end
    if (test_name == "all" || test_name == "reset") begin
      reset_dut(3);
      test_reset();
    end
    if (test_name == "all" || test_name == "load") begin
      reset_dut(3);
      test_load();
    end
    if (test_name == "all" || test_name == "load_write") begin
      reset_dut(3);
      test_load_write();
    end
    if (test_name == "all" || test_name == "load_reset") begin
      reset_dut(3);
      test_load_reset();
    end
    if (test_name == "all" || test_name == "load_restart_write") begin
      reset_dut(3);
      test_load_restart_write();
    end
    if (test_name == "all" || test_name == "load_doorbell") begin
      reset_dut(3);
      test_load_doorbell();
    end
    repeat (LOAD_WORDS + 4) next_cycle();
    check_no_load("end of test");

    $display("%s: %0d checks, %0d cycles", test_name, n_checks, cyc);
    if (n_checks < 20) fail("too few checks");
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  always @(negedge clk) cyc <= cyc + 1;

  // WATCHDOG
  initial begin
    #(2.0 * 3_000_000);
    $fatal(1, "watchdog");
  end

endmodule
