`timescale 1ns / 1ps

module tb_top;
  import tba_pkg::*;
  import tba_env_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  tba_ctl_if  ctl (.clk(clk));
  tba_axil_if axil (.clk(clk));
  tba_axi_if  axi (.clk(clk));

  tba_top dut (
      .i_clk          (clk),
      .i_rst_n        (ctl.rst_n),
      .i_axil_awvalid (axil.awvalid),
      .o_axil_awready (axil.awready),
      .i_axil_awaddr  (axil.awaddr),
      .i_axil_awprot  (axil.awprot),
      .i_axil_wvalid  (axil.wvalid),
      .o_axil_wready  (axil.wready),
      .i_axil_wdata   (axil.wdata),
      .i_axil_wstrb   (axil.wstrb),
      .o_axil_bvalid  (axil.bvalid),
      .i_axil_bready  (axil.bready),
      .o_axil_bresp   (axil.bresp),
      .i_axil_arvalid (axil.arvalid),
      .o_axil_arready (axil.arready),
      .i_axil_araddr  (axil.araddr),
      .i_axil_arprot  (axil.arprot),
      .o_axil_rvalid  (axil.rvalid),
      .i_axil_rready  (axil.rready),
      .o_axil_rdata   (axil.rdata),
      .o_axil_rresp   (axil.rresp),
      .o_axi_arvalid  (axi.arvalid),
      .i_axi_arready  (axi.arready),
      .o_axi_araddr   (axi.araddr),
      .o_axi_arlen    (axi.arlen),
      .o_axi_arsize   (axi.arsize),
      .o_axi_arburst  (axi.arburst),
      .o_axi_arid     (axi.arid),
      .o_axi_arcache  (axi.arcache),
      .o_axi_arprot   (axi.arprot),
      .i_axi_rvalid   (axi.rvalid),
      .o_axi_rready   (axi.rready),
      .i_axi_rdata    (axi.rdata),
      .i_axi_rresp    (axi.rresp),
      .i_axi_rlast    (axi.rlast),
      .i_axi_rid      (axi.rid),
      .o_axi_awvalid  (axi.awvalid),
      .i_axi_awready  (axi.awready),
      .o_axi_awaddr   (axi.awaddr),
      .o_axi_awlen    (axi.awlen),
      .o_axi_awsize   (axi.awsize),
      .o_axi_awburst  (axi.awburst),
      .o_axi_awid     (axi.awid),
      .o_axi_awcache  (axi.awcache),
      .o_axi_awprot   (axi.awprot),
      .o_axi_wvalid   (axi.wvalid),
      .i_axi_wready   (axi.wready),
      .o_axi_wdata    (axi.wdata),
      .o_axi_wstrb    (axi.wstrb),
      .o_axi_wlast    (axi.wlast),
      .i_axi_bvalid   (axi.bvalid),
      .o_axi_bready   (axi.bready),
      .i_axi_bresp    (axi.bresp),
      .i_axi_bid      (axi.bid),
      .i_frame_pulse  (ctl.frame_pulse),
      .o_dac_valid    (ctl.dac_valid),
      .o_dac_iq       (ctl.dac_iq),
      .o_irq          (ctl.irq)
  );

  tba_bus_coverage bus_coverage (
      .ctl (ctl),
      .axil(axil),
      .axi (axi)
  );

  // NO TRANSFER OFFERED IN RESET
  logic rst_seen_r = 1'b0;
  always @(posedge clk) begin
    rst_seen_r <= (ctl.rst_n !== 1'b1);
    if (ctl.rst_n !== 1'b1 && rst_seen_r &&
        (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.bvalid !== 1'b0 ||
         axil.arready !== 1'b0 || axil.rvalid !== 1'b0)) begin
      tb_errors++;
      $error("AXI4-Lite ready or valid not low during reset");
    end
    if (ctl.rst_n !== 1'b1 && rst_seen_r &&
        (axi.arvalid !== 1'b0 || axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 ||
         axi.rready !== 1'b0 || axi.bready !== 1'b0 || ctl.dac_valid !== 1'b0)) begin
      tb_errors++;
      $error("AXI4 master valid or ready, or DAC valid, not low during reset");
    end
  end

  // The top-level reset rule asks for low outputs in every reset cycle, the first included,
  // while the DMA section lets its registered outputs fall at the first reset edge.
  // +strict_reset holds the design to the top-level rule.
  bit strict_reset;
  initial strict_reset = $test$plusargs("strict_reset");
  always @(posedge clk)
    if (strict_reset && ctl.rst_n !== 1'b1 && !rst_seen_r && ctl.cycle > 2 &&
        (axil.awready === 1'b1 || axil.wready === 1'b1 || axil.bvalid === 1'b1 ||
         axil.arready === 1'b1 || axil.rvalid === 1'b1 || axi.arvalid === 1'b1 ||
         axi.awvalid === 1'b1 || axi.wvalid === 1'b1 || axi.rready === 1'b1 ||
         axi.bready === 1'b1 || ctl.dac_valid === 1'b1)) begin
      tb_errors++;
      $error("first reset cycle %0d: axil awready %b wready %b bvalid %b arready %b rvalid %b, axi arvalid %b awvalid %b wvalid %b rready %b bready %b, dac valid %b",
             ctl.cycle, axil.awready, axil.wready, axil.bvalid, axil.arready, axil.rvalid, axi.arvalid,
             axi.awvalid, axi.wvalid, axi.rready, axi.bready, ctl.dac_valid);
    end

  // WATCHDOG
  // A test moves watchdog_at to the end of its run plus a margin.
  initial begin
    longint limit;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_at = limit;
    forever begin
      repeat (1000) @(posedge clk);
      if (ctl.cycle >= watchdog_at) $fatal(1, "watchdog: cycle %0d", ctl.cycle);
    end
  end

  initial begin
    string    name;
    tba_env   env;
    tba_tests tests;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    env = new(ctl, axil, axi);
    tests = new(env);
    env.start();
    tests.run(name);
    $display("[tb] %0d cycles", ctl.cycle);
    $finish;
  end
endmodule
