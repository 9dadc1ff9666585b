`timescale 1ns / 1ps

// Synthesized top from unknown state: every control output is known in and after reset.
module tb_gate_reset;
  import tba_pkg::*;

  localparam realtime PERIOD = 2.034ns;
  localparam int unsigned RESET_CYCLES = 32;
  localparam int unsigned SETTLE_CYCLES = 8;  // reset cycles before outputs are judged
  localparam int unsigned IDLE_CYCLES = 2000;
  localparam int unsigned WATCHDOG_CYCLES = RESET_CYCLES + IDLE_CYCLES + 100;

  logic                   clk;
  logic                   rst_n;

  // PORTS
  logic                   axil_awready;
  logic                   axil_wready;
  logic                   axil_bvalid;
  logic [            1:0] axil_bresp;
  logic                   axil_arready;
  logic                   axil_rvalid;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [            1:0] axil_rresp;
  logic                   axi_arvalid;
  logic [ AXI_ADDR_W-1:0] axi_araddr;
  logic [            7:0] axi_arlen;
  logic [            2:0] axi_arsize;
  logic [            1:0] axi_arburst;
  logic [   AXI_ID_W-1:0] axi_arid;
  logic [            3:0] axi_arcache;
  logic [            2:0] axi_arprot;
  logic                   axi_rready;
  logic                   axi_awvalid;
  logic [ AXI_ADDR_W-1:0] axi_awaddr;
  logic [            7:0] axi_awlen;
  logic [            2:0] axi_awsize;
  logic [            1:0] axi_awburst;
  logic [   AXI_ID_W-1:0] axi_awid;
  logic [            3:0] axi_awcache;
  logic [            2:0] axi_awprot;
  logic                   axi_wvalid;
  logic [ AXI_DATA_W-1:0] axi_wdata;
  logic [ AXI_STRB_W-1:0] axi_wstrb;
  logic                   axi_wlast;
  logic                   axi_bready;
  logic                   dac_valid;
  logic [   N_ANT*32-1:0] dac_iq;
  logic                   irq;

  tba_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr ('0),
      .i_axil_awprot ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (1'b1),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .i_axil_araddr ('0),
      .i_axil_arprot ('0),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (1'b0),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arid    (axi_arid),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (axi_rready),
      .i_axi_rdata   ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .i_axi_rid     ('0),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (1'b0),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awid    (axi_awid),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (1'b0),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (axi_bready),
      .i_axi_bresp   ('0),
      .i_axi_bid     ('0),
      .i_frame_pulse (1'b0),
      .o_dac_valid   (dac_valid),
      .o_dac_iq      (dac_iq),
      .o_irq         (irq)
  );

  // CONTROL OUTPUTS
  localparam int unsigned N_CONTROL = 13;
  logic [N_CONTROL-1:0] control;
  string control_names[N_CONTROL] = '{
      "o_axil_awready",
      "o_axil_wready",
      "o_axil_bvalid",
      "o_axil_arready",
      "o_axil_rvalid",
      "o_axi_arvalid",
      "o_axi_rready",
      "o_axi_awvalid",
      "o_axi_wvalid",
      "o_axi_wlast",
      "o_axi_bready",
      "o_dac_valid",
      "o_irq"
  };

  assign control = {
    irq,
    dac_valid,
    axi_bready,
    axi_wlast,
    axi_wvalid,
    axi_awvalid,
    axi_rready,
    axi_arvalid,
    axil_rvalid,
    axil_arready,
    axil_bvalid,
    axil_wready,
    axil_awready
  };

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // CHECKS
  int unsigned unknown_data_bits;
  tba_gate_check_pkg::control_check #(N_CONTROL) check;

  initial begin
    check = new(control_names);
    cycle = 0;
    rst_n = 1'b0;

    repeat (SETTLE_CYCLES) @(posedge clk);
    for (int count = SETTLE_CYCLES; count < RESET_CYCLES; count++) begin
      @(negedge clk);
      check.check_known(control, "in reset", cycle);
      check.check_low(axi_arvalid, "o_axi_arvalid", cycle);
      check.check_low(axi_awvalid, "o_axi_awvalid", cycle);
      check.check_low(axi_wvalid, "o_axi_wvalid", cycle);
      @(posedge clk);
    end

    @(negedge clk);
    rst_n = 1'b1;
    for (int count = 0; count < IDLE_CYCLES; count++) begin
      @(negedge clk);
      check.check_known(control, "after reset", cycle);
    end

    // Data outputs are reported, not judged
    $display("unknown data output bits at the end:");
    unknown_data_bits = 0;
    for (int ant = 0; ant < N_ANT; ant++) begin
      unknown_data_bits += tba_gate_check_pkg::count_unknown($sformatf("o_dac_iq[%0d]", ant),
                                                             128'(dac_iq[ant*32+:32]), 32);
    end
    unknown_data_bits += tba_gate_check_pkg::count_unknown(
        "o_axil_rdata", 128'(axil_rdata), AXIL_DATA_W
    );
    $display("unknown data output bits in all: %0d", unknown_data_bits);

    check.finish((RESET_CYCLES - SETTLE_CYCLES) + IDLE_CYCLES);
    $finish;
  end

endmodule
