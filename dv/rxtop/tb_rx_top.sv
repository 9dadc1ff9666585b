`timescale 1ns / 1ps

module tb_rx_top;
  import tba_pkg::*;
  import tba_rx_env_pkg::*;

  logic clk = 1'b0;
  always #1.017 clk = ~clk;

  tba_ctl_if  ctl (.clk(clk));
  tba_axil_if axil (.clk(clk));
  tba_axi_if  axi (.clk(clk));
  tba_adc_if  adc (.clk(clk));

  tba_rx_top dut (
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
      .i_adc_valid    (adc.valid),
      .i_adc_iq       (adc.iq),
      .o_irq          (ctl.irq)
  );

  // PORT RULES
  tba_rx_axi_sva port_rules (
      .clk  (clk),
      .rst_n(ctl.rst_n),
      .axi  (axi),
      .axil (axil)
  );

  // WATCHDOG
  initial begin
    longint limit;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_at = limit;
    forever begin
      repeat (1000) @(posedge clk);
      if (ctl.cycle >= watchdog_at) $fatal(1, "watchdog: cycle %0d", ctl.cycle);
    end
  end

  initial begin
    string      name;
    tba_rx_env   env;
    tba_rx_tests tests;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    env = new(ctl, axil, axi, adc);
    tests = new(env);
    tests.run(name);
    $display("[tb] %0d cycles", ctl.cycle);
    $finish;
  end
endmodule
