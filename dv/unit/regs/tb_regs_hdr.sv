`timescale 1ns / 1ps

module tb_regs_hdr;
  import tba_pkg::*;

  import "DPI-C" function int hdr_value_count();
  import "DPI-C" function string hdr_value_name(input int i);
  import "DPI-C" function int unsigned hdr_value(input int i);
  import "DPI-C" function int hdr_mask_count();
  import "DPI-C" function string hdr_mask_name(input int i);
  import "DPI-C" function int unsigned hdr_mask_offset(input int i);
  import "DPI-C" function int unsigned hdr_mask(input int i);

  // CLOCK AND DUT
  logic                   clk;
  logic                   rst_n;
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [           31:0] wdata;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [           31:0] rdata;
  logic [            1:0] rresp;
  logic                   page_wr_fire;
  logic [AXIL_ADDR_W-1:0] page_wr_addr;
  logic [           31:0] page_wr_data;
  logic [            3:0] page_wr_strb;
  logic                   page_wr_ok;
  logic [AXIL_ADDR_W-1:0] page_rd_addr;
  logic [           31:0] page_rd_data;
  logic                   page_rd_hit;
  logic [            1:0] page_irq;

  initial clk = 1'b0;
  always #1 clk = !clk;

  /* verilator lint_off PINCONNECTEMPTY */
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
      .i_axil_wstrb    (4'hF),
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
      .o_cfg           (),
      .o_tbl_wr        (),
      .i_commit        (1'b0),
      .o_commit_req    (),
      .o_advance       (),
      .o_desc_lead     (),
      .o_sfn_init      (),
      .o_relock        (),
      .o_page_wr_fire  (page_wr_fire),
      .o_page_wr_addr  (page_wr_addr),
      .o_page_wr_data  (page_wr_data),
      .o_page_wr_strb  (page_wr_strb),
      .i_page_wr_ok    (page_wr_ok),
      .o_page_rd_addr  (page_rd_addr),
      .i_page_rd_data  (page_rd_data),
      .i_page_rd_hit   (page_rd_hit),
      .i_page_irq      (page_irq),
      .i_locked        (1'b0),
      .i_flush_busy    (1'b0),
      .i_out_time      ('0),
      .i_frame_status  ('0),
      .i_evt           ('0),
      .i_meter         ('0),
      .o_meter_clr_peak(),
      .o_meter_clr_clip(),
      .o_irq           ()
  );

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
      .o_ring_cfg    (),
      .o_ring_en     (),
      .o_ring_abort  (),
      .o_ring_tail   (),
      .o_ring_tail_wr(),
      .i_ring_head   ('0),
      .i_ring_state  ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  int errors;
  int n_checks;
  logic [31:0] expected[string];

  function automatic int evt_bit(evt_t e);
    for (int i = 0; i < N_EVT; i++) begin
      if (e[i]) return i;
    end
    return -1;
  endfunction

  // Values the header must hold, from the package and the register layout
  function automatic void build_expected();
    evt_t e;
    expected["TBA_BLOCK_ID"] = BLOCK_ID;
    expected["TBA_BLOCK_VERSION"] = BLOCK_VERSION;
    expected["TBA_REG_ID"] = 32'(REG_ID);
    expected["TBA_REG_VERSION"] = 32'(REG_VERSION);
    expected["TBA_REG_CTRL"] = 32'(REG_CTRL);
    expected["TBA_REG_STATUS"] = 32'(REG_STATUS);
    expected["TBA_REG_IRQ_STATUS"] = 32'(REG_IRQ_STATUS);
    expected["TBA_REG_IRQ_ENABLE"] = 32'(REG_IRQ_ENABLE);
    expected["TBA_REG_ADVANCE"] = 32'(REG_ADVANCE);
    expected["TBA_REG_DESC_LEAD"] = 32'(REG_DESC_LEAD);
    expected["TBA_REG_SFN_INIT"] = 32'(REG_SFN_INIT);
    expected["TBA_REG_TIME"] = 32'(REG_TIME);
    expected["TBA_REG_FRAME_STATUS"] = 32'(REG_FRAME_STATUS);
    expected["TBA_REG_TDD_PATTERN"] = 32'(REG_TDD_PATTERN);
    expected["TBA_REG_DWPTS_NORM"] = 32'(REG_DWPTS_NORM);
    expected["TBA_REG_DWPTS_EXT"] = 32'(REG_DWPTS_EXT);
    expected["TBA_REG_CFR_CTRL"] = 32'(REG_CFR_CTRL);
    expected["TBA_REG_CFR_THRESH0"] = 32'(REG_CFR_THRESH0);
    expected["TBA_REG_CFR_THRESH1"] = 32'(REG_CFR_THRESH1);
    expected["TBA_REG_CFR_PULSE_LEN"] = 32'(REG_CFR_PULSE_LEN);
    expected["TBA_REG_METER_CTRL"] = 32'(REG_METER_CTRL);
    expected["TBA_REG_ANT_DELAY"] = 32'(REG_ANT_DELAY);
    expected["TBA_REG_CLIP_LEVEL"] = 32'(REG_CLIP_LEVEL);
    expected["TBA_REG_CAR_BASE"] = 32'(REG_CAR_BASE);
    expected["TBA_REG_CAR_STRIDE"] = 32'(REG_CAR_STRIDE);
    expected["TBA_CAR_CTRL"] = 32'(CAR_CTRL);
    expected["TBA_CAR_CP_MASK"] = 32'(CAR_CP_MASK);
    expected["TBA_CAR_FFT_SHIFT"] = 32'(CAR_FFT_SHIFT);
    expected["TBA_CAR_WIN_LEN"] = 32'(CAR_WIN_LEN);
    expected["TBA_CAR_NCO_FREQ"] = 32'(CAR_NCO_FREQ);
    expected["TBA_CAR_GAIN0"] = 32'(CAR_GAIN0);
    expected["TBA_REG_CAR(1,TBA_CAR_NCO_FREQ)"] = 32'(REG_CAR_BASE + REG_CAR_STRIDE + CAR_NCO_FREQ);
    expected["TBA_REG_CAR_GAIN(1,3)"] = 32'(REG_CAR_BASE + REG_CAR_STRIDE + CAR_GAIN0) + 12;
    expected["TBA_REG_WIN_BASE"] = 32'(REG_WIN_BASE);
    expected["TBA_REG_WIN_STRIDE"] = 32'h100;
    expected["TBA_REG_WIN(1,63)"] = 32'(REG_WIN_BASE) + 32'h100 + 4 * 63;
    expected["TBA_REG_PULSE_BASE"] = 32'(REG_PULSE_BASE);
    expected["TBA_REG_PULSE(63)"] = 32'(REG_PULSE_BASE) + 4 * 63;
    expected["TBA_WIN_TAPS"] = WIN_TAPS;
    expected["TBA_PULSE_TAPS"] = PULSE_TAPS;
    expected["TBA_REG_RING_BASE"] = 32'(REG_RING_BASE);
    expected["TBA_REG_RING_STRIDE"] = 32'(REG_RING_STRIDE);
    expected["TBA_RING_BASE_LO"] = 32'(RING_BASE_LO);
    expected["TBA_RING_BASE_HI"] = 32'(RING_BASE_HI);
    expected["TBA_RING_SIZE"] = 32'(RING_SIZE);
    expected["TBA_RING_HEAD"] = 32'(RING_HEAD);
    expected["TBA_RING_TAIL"] = 32'(RING_TAIL);
    expected["TBA_RING_CTRL"] = 32'(RING_CTRL);
    expected["TBA_RING_STATUS"] = 32'(RING_STATUS);
    expected["TBA_REG_RING(1,TBA_RING_STATUS)"] = 32'(REG_RING_BASE + REG_RING_STRIDE + RING_STATUS);
    expected["TBA_REG_CNT_BASE"] = 32'(REG_CNT_BASE);
    expected["TBA_REG_CNT(12)"] = 32'(REG_CNT_BASE) + 4 * (N_EVT - 1);
    expected["TBA_REG_METER_BASE"] = 32'(REG_METER_BASE);
    expected["TBA_REG_METER_STRIDE"] = 32'h10;
    expected["TBA_METER_POWER_LO"] = 32'(METER_POWER_LO);
    expected["TBA_METER_POWER_HI"] = 32'(METER_POWER_HI);
    expected["TBA_METER_PEAK"] = 32'(METER_PEAK);
    expected["TBA_METER_CLIP"] = 32'(METER_CLIP);
    expected["TBA_REG_METER(3,TBA_METER_CLIP)"] = 32'(REG_METER_BASE) + 3 * 32'h10 + 32'(METER_CLIP);

    expected["TBA_CTRL_COMMIT_REQ_SHIFT"] = 0;
    expected["TBA_CTRL_COMMIT_REQ_MASK"] = 32'h1;
    expected["TBA_CTRL_RELOCK_SHIFT"] = 1;
    expected["TBA_CTRL_RELOCK_MASK"] = 32'h2;
    expected["TBA_STATUS_LOCKED_SHIFT"] = 0;
    expected["TBA_STATUS_LOCKED_MASK"] = 32'h1;
    expected["TBA_STATUS_COMMIT_PEND_SHIFT"] = 1;
    expected["TBA_STATUS_COMMIT_PEND_MASK"] = 32'h2;
    expected["TBA_STATUS_FLUSH_BUSY_SHIFT"] = 2;
    expected["TBA_STATUS_FLUSH_BUSY_MASK"] = 32'h4;

    e = '0;
    e.missing_desc = 1'b1;
    expected["TBA_EVT_MISSING_DESC"] = evt_bit(e);
    e = '0;
    e.late_desc = 1'b1;
    expected["TBA_EVT_LATE_DESC"] = evt_bit(e);
    e = '0;
    e.invalid_desc = 1'b1;
    expected["TBA_EVT_INVALID_DESC"] = evt_bit(e);
    e = '0;
    e.grid_late = 1'b1;
    expected["TBA_EVT_GRID_LATE"] = evt_bit(e);
    e = '0;
    e.bus_err = 1'b1;
    expected["TBA_EVT_BUS_ERR"] = evt_bit(e);
    e = '0;
    e.late_sym = 1'b1;
    expected["TBA_EVT_LATE_SYM"] = evt_bit(e);
    e = '0;
    e.pulse_err = 1'b1;
    expected["TBA_EVT_PULSE_ERR"] = evt_bit(e);
    e = '0;
    e.cfr_skip = 1'b1;
    expected["TBA_EVT_CFR_SKIP"] = evt_bit(e);
    e = '0;
    e.sat_fft = 1'b1;
    expected["TBA_EVT_SAT_FFT"] = evt_bit(e);
    e = '0;
    e.sat_duc = 1'b1;
    expected["TBA_EVT_SAT_DUC"] = evt_bit(e);
    e = '0;
    e.sat_mix = 1'b1;
    expected["TBA_EVT_SAT_MIX"] = evt_bit(e);
    e = '0;
    e.sat_cfr = 1'b1;
    expected["TBA_EVT_SAT_CFR"] = evt_bit(e);
    e = '0;
    e.sat_dac = 1'b1;
    expected["TBA_EVT_SAT_DAC"] = evt_bit(e);
    expected["TBA_N_EVT"] = N_EVT;
    expected["TBA_IRQ_COMMIT"] = IRQ_COMMIT;
    expected["TBA_IRQ_LOCKED"] = IRQ_LOCKED;
    expected["TBA_IRQ_RING0_IDLE"] = IRQ_RING0_IDLE;
    expected["TBA_IRQ_RING1_IDLE"] = IRQ_RING1_IDLE;
    expected["TBA_IRQ_MASK"] = (32'd1 << N_IRQ) - 1;

    expected["TBA_ADVANCE_MASK"] = (32'd1 << ADVANCE_W) - 1;
    expected["TBA_ADVANCE_MAX"] = ADVANCE_MAX;
    expected["TBA_DESC_LEAD_MASK"] = (32'd1 << DESC_LEAD_W) - 1;
    expected["TBA_DESC_LEAD_DEFAULT"] = DESC_LEAD_DEFAULT;
    expected["TBA_SFN_INIT_MASK"] = 32'h3FF;
    expected["TBA_FRAME_STATUS_SFN_SHIFT"] = 0;
    expected["TBA_FRAME_STATUS_SFN_MASK"] = 32'h3FF;
    expected["TBA_FRAME_STATUS_SF_SHIFT"] = 10;
    expected["TBA_FRAME_STATUS_SF_MASK"] = 32'h3C00;
    expected["TBA_TDD_SHIFT(9)"] = 18;
    expected["TBA_TDD_MASK(9)"] = 32'h3 << 18;
    expected["TBA_TDD_DL"] = 32'(SF_DL);
    expected["TBA_TDD_SPECIAL"] = 32'(SF_SPECIAL);
    expected["TBA_TDD_UL"] = 32'(SF_UL);
    expected["TBA_DWPTS_MASK"] = 32'h7FFF;
    expected["TBA_CFR_CTRL_BYPASS_SHIFT(1)"] = 1;
    expected["TBA_CFR_CTRL_BYPASS_MASK(1)"] = 32'h2;
    expected["TBA_ANT_DELAY_SHIFT(3)"] = 24;
    expected["TBA_ANT_DELAY_MASK(3)"] = 32'h3F << 24;
    expected["TBA_CAR_CTRL_EN_SHIFT"] = 0;
    expected["TBA_CAR_CTRL_N_RB_SHIFT"] = 8;
    expected["TBA_CAR_CTRL_N_RB_MASK"] = ((32'd1 << RB_W) - 1) << 8;
    expected["TBA_CAR_FFT_SHIFT_DEFAULT"] = 32'(FFT_SHIFT_DEFAULT);
    expected["TBA_RING_IDX_MASK"] = (32'd1 << RING_IDX_W) - 1;
    expected["TBA_RING_CTRL_EN_SHIFT"] = 0;
    expected["TBA_RING_CTRL_EN_MASK"] = 32'h1;
    expected["TBA_RING_CTRL_ABORT_SHIFT"] = 1;
    expected["TBA_RING_CTRL_ABORT_MASK"] = 32'h2;
    expected["TBA_RING_STATUS_STATE_MASK"] = 32'h3;
    expected["TBA_RING_STATE_IDLE"] = 32'(RING_IDLE);
    expected["TBA_RING_STATE_RUNNING"] = 32'(RING_RUNNING);
    expected["TBA_RING_STATE_ABORTING"] = 32'(RING_ABORTING);
    expected["TBA_CNT_CLEAR"] = 32'h1;
    expected["TBA_METER_CLEAR"] = 32'h1;
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    #0.2;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data);
    bit aw_done;
    bit w_done;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!aw_done || !w_done) begin
      awvalid = !aw_done;
      awaddr  = addr;
      wvalid  = !w_done;
      wdata   = data;
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      next_cycle();
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    while (!bvalid) next_cycle();
    if (bresp != AXI_RESP_OKAY) begin
      errors++;
      $error("write to %h refused", addr);
    end
    next_cycle();
    bready = 1'b0;
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    bit done;
    done = 1'b0;
    while (!done) begin
      arvalid = 1'b1;
      araddr  = addr;
      if (arready) done = 1'b1;
      next_cycle();
    end
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) next_cycle();
    data = rdata;
    next_cycle();
    rready = 1'b0;
  endtask

  initial begin
    int seen[string];
    errors   = 0;
    n_checks = 0;
    rst_n    = 1'b0;
    awvalid  = 1'b0;
    wvalid   = 1'b0;
    bready   = 1'b0;
    arvalid  = 1'b0;
    rready   = 1'b0;
    awaddr   = '0;
    araddr   = '0;
    wdata    = '0;
    build_expected();

    // every header value against the package
    for (int i = 0; i < hdr_value_count(); i++) begin
      string name;
      name = hdr_value_name(i);
      n_checks++;
      seen[name] = 1;
      if (!expected.exists(name)) begin
        errors++;
        $error("header value %s has no expected value", name);
      end else if (hdr_value(i) != expected[name]) begin
        errors++;
        $error("header %s = %h, expected %h", name, hdr_value(i), expected[name]);
      end
    end
    foreach (expected[name]) begin
      if (!seen.exists(name)) begin
        errors++;
        $error("expected value %s not exported by the header test", name);
      end
    end

    // writable bits of each register against the register file
    repeat (3) next_cycle();
    rst_n = 1'b1;
    repeat (2) next_cycle();
    for (int i = 0; i < hdr_mask_count(); i++) begin
      logic [31:0] v;
      write(12'(hdr_mask_offset(i)), 32'hFFFF_FFFF);
      read(12'(hdr_mask_offset(i)), v);
      n_checks++;
      if (v != hdr_mask(i)) begin
        errors++;
        $error("register %s keeps %h, header mask %h", hdr_mask_name(i), v, hdr_mask(i));
      end
    end

    $display("header: %0d checks", n_checks);
    if (n_checks < 100) begin
      errors++;
      $error("too few header checks");
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #100000;
    $fatal(1, "watchdog");
  end

endmodule
