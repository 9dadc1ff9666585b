`timescale 1ns / 1ps

module tb_rx_regs_hdr;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  import "DPI-C" function int rx_hdr_count(input int which);
  import "DPI-C" function string rx_hdr_name(
    input int which,
    input int i
  );
  import "DPI-C" function int unsigned rx_hdr_word(
    input int which,
    input int i,
    input int field
  );

  localparam int VALUES = 0;
  localparam int REGS = 1;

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

  initial clk = 1'b0;
  always #1 clk = !clk;

  /* verilator lint_off PINCONNECTEMPTY */
  tba_rx_regs u_dut (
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
      .i_commit        (1'b0),
      .o_commit_req    (),
      .o_rx_advance    (),
      .o_sfn_init      (),
      .o_relock        (),
      .o_ring_cfg      (),
      .o_ring_run      (),
      .o_ring_clr      (),
      .o_ring_cons     (),
      .i_ring_prod     ('0),
      .i_ring_state    ('0),
      .i_ring_err_slot ('0),
      .i_ring_seq      ('0),
      .i_locked        (1'b0),
      .i_flush_busy    (1'b0),
      .i_frame_status  ('0),
      .i_free_cnt      ('0),
      .i_free_min      ('0),
      .i_evt           ('0),
      .i_slot_evt      ('0),
      .i_meter         ('0),
      .o_meter_clr_peak(),
      .o_meter_clr_clip(),
      .o_irq           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  int errors;
  int n_checks;
  logic [31:0] expected[string];

  // Bit position of the one set bit of an event record
  function automatic int evt_bit(rx_evt_t e);
    for (int i = 0; i < N_RX_EVT; i++) begin
      if (e[i]) return i;
    end
    return -1;
  endfunction

  function automatic logic [31:0] field(int lsb, int width);
    return ((33'd1 << width) - 1) << lsb;
  endfunction

  // EXPECTED VALUES
  // From the package constants and the field layout of the register map
  function automatic void build_expected();
    rx_evt_t e;
    expected["TBA_RX_BLOCK_ID"] = RX_BLOCK_ID;
    expected["TBA_RX_BLOCK_VERSION"] = RX_BLOCK_VERSION;
    expected["TBA_RX_REG_ID"] = 32'(RX_REG_ID);
    expected["TBA_RX_REG_VERSION"] = 32'(RX_REG_VERSION);
    expected["TBA_RX_REG_CTRL"] = 32'(RX_REG_CTRL);
    expected["TBA_RX_REG_STATUS"] = 32'(RX_REG_STATUS);
    expected["TBA_RX_REG_IRQ_STATUS"] = 32'(RX_REG_IRQ_STATUS);
    expected["TBA_RX_REG_IRQ_ENABLE"] = 32'(RX_REG_IRQ_ENABLE);
    expected["TBA_RX_REG_ADVANCE"] = 32'(RX_REG_ADVANCE);
    expected["TBA_RX_REG_SFN_INIT"] = 32'(RX_REG_SFN_INIT);
    expected["TBA_RX_REG_FRAME_STATUS"] = 32'(RX_REG_FRAME_STATUS);
    expected["TBA_RX_REG_POOL_STATUS"] = 32'(RX_REG_POOL_STATUS);
    expected["TBA_RX_REG_TDD_PATTERN"] = 32'(RX_REG_TDD_PATTERN);
    expected["TBA_RX_REG_UPPTS"] = 32'(RX_REG_UPPTS);
    expected["TBA_RX_REG_METER_CTRL"] = 32'(RX_REG_METER_CTRL);
    expected["TBA_RX_REG_CLIP_LEVEL"] = 32'(RX_REG_CLIP_LEVEL);
    expected["TBA_RX_REG_CAR_BASE"] = 32'(RX_REG_CAR_BASE);
    expected["TBA_RX_REG_CAR_STRIDE"] = 32'(RX_REG_CAR_STRIDE);
    expected["TBA_RX_CAR_CTRL"] = 32'(RX_CAR_CTRL);
    expected["TBA_RX_CAR_CP_MASK"] = 32'(RX_CAR_CP_MASK);
    expected["TBA_RX_CAR_FFT_SHIFT"] = 32'(RX_CAR_FFT_SHIFT);
    expected["TBA_RX_CAR_FFT_ADV"] = 32'(RX_CAR_FFT_ADV);
    expected["TBA_RX_CAR_NCO_FREQ"] = 32'(RX_CAR_NCO_FREQ);
    expected["TBA_RX_CAR_GAIN0"] = 32'(RX_CAR_GAIN0);
    expected["TBA_RX_CAR_PRACH_CTRL"] = 32'(RX_CAR_PRACH_CTRL);
    expected["TBA_RX_CAR_PRACH_NCO"] = 32'(RX_CAR_PRACH_NCO);
    expected["TBA_RX_CAR_PRACH_SHIFT"] = 32'(RX_CAR_PRACH_SHIFT);
    expected["TBA_RX_REG_CAR(1,TBA_RX_CAR_PRACH_SHIFT)"] =
        32'(RX_REG_CAR_BASE) + 32'(RX_REG_CAR_STRIDE) + 32'(RX_CAR_PRACH_SHIFT);
    expected["TBA_RX_REG_CAR_GAIN(1,3)"] =
        32'(RX_REG_CAR_BASE) + 32'(RX_REG_CAR_STRIDE) + 32'(RX_CAR_GAIN0) + 12;
    expected["TBA_RX_REG_RING_BASE"] = 32'(RX_REG_RING_BASE);
    expected["TBA_RX_REG_RING_STRIDE"] = 32'(RX_REG_RING_STRIDE);
    expected["TBA_RX_RING_BASE_LO"] = 32'(RXR_BASE_LO);
    expected["TBA_RX_RING_BASE_HI"] = 32'(RXR_BASE_HI);
    expected["TBA_RX_RING_SLOTS"] = 32'(RXR_SLOTS);
    expected["TBA_RX_RING_SLOT_STRIDE"] = 32'(RXR_SLOT_STRIDE);
    expected["TBA_RX_RING_BLOCK_STRIDE"] = 32'(RXR_BLOCK_STRIDE);
    expected["TBA_RX_RING_PROD"] = 32'(RXR_PROD);
    expected["TBA_RX_RING_CONS"] = 32'(RXR_CONS);
    expected["TBA_RX_RING_CTRL"] = 32'(RXR_CTRL);
    expected["TBA_RX_RING_STATUS"] = 32'(RXR_STATUS);
    expected["TBA_RX_RING_ERR_SLOT"] = 32'(RXR_ERR_SLOT);
    expected["TBA_RX_RING_SEQ"] = 32'(RXR_SEQ);
    expected["TBA_RX_REG_RING(3,TBA_RX_RING_SEQ)"] =
        32'(RX_REG_RING_BASE) + 3 * 32'(RX_REG_RING_STRIDE) + 32'(RXR_SEQ);
    expected["TBA_RX_N_RING"] = N_RING;
    expected["TBA_RX_REG_CNT_BASE"] = 32'(RX_REG_CNT_BASE);
    expected["TBA_RX_REG_CNT(10)"] = 32'(RX_REG_CNT_BASE) + 4 * (N_RX_EVT - 1);
    expected["TBA_RX_REG_METER_BASE"] = 32'(RX_REG_METER_BASE);
    expected["TBA_RX_REG_METER_STRIDE"] = 32'h10;
    expected["TBA_RX_METER_POWER_LO"] = 32'(METER_POWER_LO);
    expected["TBA_RX_METER_POWER_HI"] = 32'(METER_POWER_HI);
    expected["TBA_RX_METER_PEAK"] = 32'(METER_PEAK);
    expected["TBA_RX_METER_CLIP"] = 32'(METER_CLIP);
    expected["TBA_RX_REG_METER(3,TBA_RX_METER_CLIP)"] =
        32'(RX_REG_METER_BASE) + 3 * 32'h10 + 32'(METER_CLIP);

    expected["TBA_RX_CTRL_COMMIT_REQ_SHIFT"] = 0;
    expected["TBA_RX_CTRL_COMMIT_REQ_MASK"] = field(0, 1);
    expected["TBA_RX_CTRL_RELOCK_SHIFT"] = 1;
    expected["TBA_RX_CTRL_RELOCK_MASK"] = field(1, 1);
    expected["TBA_RX_STATUS_LOCKED_SHIFT"] = 0;
    expected["TBA_RX_STATUS_LOCKED_MASK"] = field(0, 1);
    expected["TBA_RX_STATUS_COMMIT_PEND_SHIFT"] = 1;
    expected["TBA_RX_STATUS_COMMIT_PEND_MASK"] = field(1, 1);
    expected["TBA_RX_STATUS_FLUSH_BUSY_SHIFT"] = 2;
    expected["TBA_RX_STATUS_FLUSH_BUSY_MASK"] = field(2, 1);

    e = '0;
    e.pulse_err = 1'b1;
    expected["TBA_RX_EVT_PULSE_ERR"] = evt_bit(e);
    e = '0;
    e.cadence = 1'b1;
    expected["TBA_RX_EVT_CADENCE"] = evt_bit(e);
    e = '0;
    e.sat_ddc = 1'b1;
    expected["TBA_RX_EVT_SAT_DDC"] = evt_bit(e);
    e = '0;
    e.sat_prach = 1'b1;
    expected["TBA_RX_EVT_SAT_PRACH"] = evt_bit(e);
    e = '0;
    e.sat_fft = 1'b1;
    expected["TBA_RX_EVT_SAT_FFT"] = evt_bit(e);
    e = '0;
    e.sat_pack = 1'b1;
    expected["TBA_RX_EVT_SAT_PACK"] = evt_bit(e);
    e = '0;
    e.overrun = 1'b1;
    expected["TBA_RX_EVT_OVERRUN"] = evt_bit(e);
    e = '0;
    e.ring_full = 1'b1;
    expected["TBA_RX_EVT_RING_FULL"] = evt_bit(e);
    e = '0;
    e.slot_size = 1'b1;
    expected["TBA_RX_EVT_SLOT_SIZE"] = evt_bit(e);
    e = '0;
    e.bus_err = 1'b1;
    expected["TBA_RX_EVT_BUS_ERR"] = evt_bit(e);
    e = '0;
    e.prach_skip = 1'b1;
    expected["TBA_RX_EVT_PRACH_SKIP"] = evt_bit(e);
    expected["TBA_RX_N_EVT"] = N_RX_EVT;
    expected["TBA_RX_IRQ_SF_DONE0"] = RX_IRQ_SF_DONE0;
    expected["TBA_RX_IRQ_SF_DONE1"] = RX_IRQ_SF_DONE1;
    expected["TBA_RX_IRQ_PRACH"] = RX_IRQ_PRACH;
    expected["TBA_RX_IRQ_COMMIT"] = RX_IRQ_COMMIT;
    expected["TBA_RX_IRQ_LOCKED"] = RX_IRQ_LOCKED;
    expected["TBA_RX_IRQ_MASK"] = field(0, N_RX_IRQ);

    expected["TBA_RX_ADVANCE_MASK"] = field(0, RX_ADVANCE_W);
    expected["TBA_RX_ADVANCE_MAX"] = RX_ADVANCE_MAX;
    expected["TBA_RX_SFN_INIT_MASK"] = field(0, 10);
    expected["TBA_RX_FRAME_STATUS_SFN_SHIFT"] = 0;
    expected["TBA_RX_FRAME_STATUS_SFN_MASK"] = field(0, 10);
    expected["TBA_RX_FRAME_STATUS_SF_SHIFT"] = 10;
    expected["TBA_RX_FRAME_STATUS_SF_MASK"] = field(10, 4);
    expected["TBA_RX_POOL_STATUS_FREE_SHIFT"] = 0;
    expected["TBA_RX_POOL_STATUS_FREE_MASK"] = field(0, RX_PAGE_W + 1);
    expected["TBA_RX_POOL_STATUS_MIN_SHIFT"] = 16;
    expected["TBA_RX_POOL_STATUS_MIN_MASK"] = field(16, RX_PAGE_W + 1);
    expected["TBA_RX_TDD_SHIFT(9)"] = 18;
    expected["TBA_RX_TDD_MASK(9)"] = field(18, 2);
    expected["TBA_RX_TDD_DL"] = 32'(SF_DL);
    expected["TBA_RX_TDD_SPECIAL"] = 32'(SF_SPECIAL);
    expected["TBA_RX_TDD_UL"] = 32'(SF_UL);
    expected["TBA_RX_TDD_FDD"] = 32'h0;
    for (int sf = 0; sf < N_SUBFRAME; sf++) begin
      expected["TBA_RX_TDD_FDD"] |= 32'(SF_UL) << (2 * sf);
    end
    expected["TBA_RX_UPPTS_MASK"] = field(0, 2);
    expected["TBA_RX_UPPTS_MAX"] = 2;
    expected["TBA_RX_METER_CTRL_LOG2_MASK"] = field(0, 5);
    expected["TBA_RX_CLIP_LEVEL_MASK"] = field(0, 16);
    expected["TBA_RX_CAR_CTRL_EN_SHIFT"] = 0;
    expected["TBA_RX_CAR_CTRL_EN_MASK"] = field(0, 1);
    expected["TBA_RX_CAR_CTRL_N_RB_SHIFT"] = 8;
    expected["TBA_RX_CAR_CTRL_N_RB_MASK"] = field(8, RB_W);
    expected["TBA_RX_CAR_CTRL_COMP_SHIFT"] = 16;
    expected["TBA_RX_CAR_CTRL_COMP_MASK"] = field(16, 1);
    expected["TBA_RX_CAR_N_RB_MIN"] = 6;
    expected["TBA_RX_CAR_N_RB_MAX"] = MAX_RB;
    expected["TBA_RX_CAR_CP_MASK_MASK"] = field(0, N_SUBFRAME);
    expected["TBA_RX_CAR_FFT_SHIFT_MASK"] = field(0, 11);
    expected["TBA_RX_CAR_FFT_SHIFT_DEFAULT"] = 32'(RX_FFT_SHIFT_DEFAULT);
    expected["TBA_RX_CAR_FFT_ADV_MASK"] = field(0, FFT_ADV_W);
    expected["TBA_RX_CAR_GAIN_MASK"] = field(0, 16);
    expected["TBA_RX_CAR_GAIN_ONE"] = 32'h8000;
    expected["TBA_RX_PRACH_CTRL_EN_SHIFT"] = 0;
    expected["TBA_RX_PRACH_CTRL_EN_MASK"] = field(0, 1);
    expected["TBA_RX_PRACH_CTRL_FORMAT_SHIFT"] = 1;
    expected["TBA_RX_PRACH_CTRL_FORMAT_MASK"] = field(1, 3);
    expected["TBA_RX_PRACH_CTRL_EVEN_SHIFT"] = 4;
    expected["TBA_RX_PRACH_CTRL_EVEN_MASK"] = field(4, 1);
    expected["TBA_RX_PRACH_CTRL_SF_SHIFT"] = 16;
    expected["TBA_RX_PRACH_CTRL_SF_MASK"] = field(16, N_SUBFRAME);
    expected["TBA_RX_PRACH_SHIFT_MASK"] = field(0, 11);
    expected["TBA_RX_RING_BASE_LO_MASK"] = field(6, 26);
    expected["TBA_RX_RING_BASE_HI_MASK"] = field(0, AXI_ADDR_W - 32);
    expected["TBA_RX_RING_SLOTS_MASK"] = field(0, RX_RING_IDX_W + 1);
    expected["TBA_RX_RING_SLOTS_MIN"] = 2;
    expected["TBA_RX_RING_SLOTS_MAX"] = 1 << RX_RING_IDX_W;
    expected["TBA_RX_RING_STRIDE_MASK"] = field(6, STRIDE_W - 6);
    expected["TBA_RX_RING_IDX_MASK"] = field(0, RX_RING_IDX_W);
    expected["TBA_RX_RING_CTRL_RUN_SHIFT"] = 0;
    expected["TBA_RX_RING_CTRL_RUN_MASK"] = field(0, 1);
    expected["TBA_RX_RING_CTRL_CLEAR_SHIFT"] = 1;
    expected["TBA_RX_RING_CTRL_CLEAR_MASK"] = field(1, 1);
    expected["TBA_RX_RING_STATUS_STATE_MASK"] = field(0, 2);
    expected["TBA_RX_RING_STATE_STOPPED"] = 32'(RXR_STOPPED);
    expected["TBA_RX_RING_STATE_RUNNING"] = 32'(RXR_RUNNING);
    expected["TBA_RX_RING_STATE_STOPPING"] = 32'(RXR_STOPPING);
    expected["TBA_RX_RING_STATE_ERROR"] = 32'(RXR_ERROR);
    expected["TBA_RX_CNT_CLEAR"] = 32'h1;
    expected["TBA_RX_METER_CLEAR"] = 32'h1;
  endfunction

  // ONE ACCESS AT A TIME
  // Offers the address (and data) in the next cycle whose ready is high,
  // then takes the response.
  task automatic bus_access(bit write, logic [11:0] addr, logic [31:0] data_in,
                            output logic [31:0] data_out);
    @(negedge clk);
    if (write) begin
      awaddr  = addr;
      wdata   = data_in;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      do @(posedge clk); while (!(awready && wready));
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      bready  = 1'b1;
      do @(posedge clk); while (!bvalid);
      if (bresp !== AXI_RESP_OKAY) begin
        errors++;
        $error("write to %h answered %0d", addr, bresp);
      end
      @(negedge clk);
      bready = 1'b0;
    end else begin
      araddr  = addr;
      arvalid = 1'b1;
      do @(posedge clk); while (!arready);
      @(negedge clk);
      arvalid = 1'b0;
      rready  = 1'b1;
      do @(posedge clk); while (!rvalid);
      data_out = rdata;
      @(negedge clk);
      rready = 1'b0;
    end
  endtask

  initial begin
    int          missing;
    logic [31:0] ignored;
    logic [31:0] back;
    errors = 0;
    n_checks = 0;
    {awvalid, wvalid, arvalid, bready, rready} = '0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    rst_n = 1'b0;
    build_expected();

    // HEADER VALUES
    // Each value is checked once, and whatever is left over was never exported.
    for (int i = 0; i < rx_hdr_count(VALUES); i++) begin
      string name;
      name = rx_hdr_name(VALUES, i);
      n_checks++;
      if (!expected.exists(name)) begin
        errors++;
        $error("header exports %s, which has no expected value", name);
        continue;
      end
      if (rx_hdr_word(VALUES, i, 0) != expected[name]) begin
        errors++;
        $error("%s is %h in the header and %h in the design", name, rx_hdr_word(VALUES, i, 0),
               expected[name]);
      end
      expected.delete(name);
    end
    missing = expected.size();
    foreach (expected[name]) $error("the header test leaves out %s", name);
    errors += missing;

    // WRITABLE BITS
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < rx_hdr_count(REGS); i++) begin
      bus_access(1'b1, 12'(rx_hdr_word(REGS, i, 0)), '1, ignored);
      bus_access(1'b0, 12'(rx_hdr_word(REGS, i, 0)), '0, back);
      n_checks++;
      if (back !== rx_hdr_word(REGS, i, 1)) begin
        errors++;
        $error("%s reads %h after a write of all ones, the header gives %h", rx_hdr_name(REGS, i),
               back, rx_hdr_word(REGS, i, 1));
      end
    end

    // A header test that checks little has lost its tables
    if (n_checks < 150) begin
      errors++;
      $error("only %0d header checks", n_checks);
    end
    $display("rx header: %0d values and registers checked, %0d errors", n_checks, errors);
    if (errors != 0) $fatal(1, "RESULT: FAIL");
    $display("RESULT: PASS");
    $finish;
  end

  // WATCHDOG
  initial begin
    #100000;
    $fatal(1, "watchdog");
  end

endmodule
