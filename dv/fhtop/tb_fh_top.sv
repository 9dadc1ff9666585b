`timescale 1ns / 1ps

module tb_fh_top;
  import tba_pkg::*;
  import tba_fh_env_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  tba_ctl_if  ctl (.clk(clk));
  tba_axil_if axil (.clk(clk));
  tba_axi_if  axi (.clk(clk));
  tba_fh_if   fh ();

  // The DMA build's master is absent, so the memory model sees an idle bus
  assign axi.arvalid = 1'b0;
  assign axi.araddr = '0;
  assign axi.arlen = '0;
  assign axi.arsize = '0;
  assign axi.arburst = '0;
  assign axi.arid = '0;
  assign axi.arcache = '0;
  assign axi.arprot = '0;
  assign axi.rready = 1'b0;
  assign axi.awvalid = 1'b0;
  assign axi.awaddr = '0;
  assign axi.awlen = '0;
  assign axi.awsize = '0;
  assign axi.awburst = '0;
  assign axi.awid = '0;
  assign axi.awcache = '0;
  assign axi.awprot = '0;
  assign axi.wvalid = 1'b0;
  assign axi.wdata = '0;
  assign axi.wstrb = '0;
  assign axi.wlast = 1'b0;
  assign axi.bready = 1'b0;

  tba_fh_top dut (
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
      .i_fh_clk       (fh.clk),
      .i_fh_rst_n     (fh.rst_n),
      .i_fh_tvalid    (fh.tvalid),
      .i_fh_tdata     (fh.tdata),
      .i_fh_tkeep     (fh.tkeep),
      .i_fh_tlast     (fh.tlast),
      .i_fh_tuser     (fh.tuser),
      .i_frame_pulse  (ctl.frame_pulse),
      .o_dac_valid    (ctl.dac_valid),
      .o_dac_iq       (ctl.dac_iq),
      .o_irq          (ctl.irq)
  );

  // NO TRANSFER OFFERED IN RESET
  // The outputs are unknown until the first reset edge after power-up, so the
  // check starts once the core has run. From then on every reset cycle counts,
  // the first included.
  logic run_seen_r = 1'b0;
  always @(posedge clk) begin
    if (ctl.rst_n === 1'b1) run_seen_r <= 1'b1;
    if (ctl.rst_n !== 1'b1 && run_seen_r &&
        (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.bvalid !== 1'b0 ||
         axil.arready !== 1'b0 || axil.rvalid !== 1'b0 || ctl.dac_valid !== 1'b0)) begin
      tb_errors++;
      $error("AXI4-Lite ready or valid, or DAC valid, not low during reset");
    end
  end

  // STREAM DRIVER RULES
  logic fh_in_frame_r = 1'b0;
  always @(posedge fh.clk) begin
    if (fh.rst_n !== 1'b1) fh_in_frame_r <= 1'b0;
    else if (fh.tvalid === 1'b1) fh_in_frame_r <= !fh.tlast;
  end

  property p_no_beat_in_reset;
    @(posedge fh.clk) fh.rst_n !== 1'b1 |-> fh.tvalid === 1'b0;
  endproperty

  property p_keep_full;
    @(posedge fh.clk) disable iff (fh.keep_fault)
      fh.rst_n === 1'b1 && fh.tvalid === 1'b1 && fh.tlast === 1'b0 |-> fh.tkeep === 8'hFF;
  endproperty

  property p_keep_last;
    @(posedge fh.clk) disable iff (fh.keep_fault)
      fh.rst_n === 1'b1 && fh.tvalid === 1'b1 && fh.tlast === 1'b1 |->
        fh.tkeep !== 8'h00 && ((fh.tkeep & (fh.tkeep + 8'd1)) === 8'h00);
  endproperty

  property p_user_at_last;
    @(posedge fh.clk) fh.rst_n === 1'b1 && fh.tvalid === 1'b1 && fh.tlast === 1'b0 |-> fh.tuser === 1'b0;
  endproperty

  property p_known;
    @(posedge fh.clk) fh.rst_n === 1'b1 |-> !$isunknown({fh.tvalid, fh.tlast, fh.tuser, fh.tkeep});
  endproperty

  a_no_beat_in_reset : assert property (p_no_beat_in_reset) else begin tb_errors++; $error("stream beat in reset"); end
  a_keep_full : assert property (p_keep_full) else begin tb_errors++; $error("TKEEP %h before the last beat", fh.tkeep); end
  a_keep_last : assert property (p_keep_last) else begin tb_errors++; $error("last TKEEP %h not a run from bit 0", fh.tkeep); end
  a_user_at_last : assert property (p_user_at_last) else begin tb_errors++; $error("TUSER before the last beat"); end
  a_known : assert property (p_known) else begin tb_errors++; $error("unknown stream control"); end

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
    string       name;
    tba_fh_env   env;
    tba_fh_tests tests;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    env = new(ctl, axil, axi, fh);
    tests = new(env);
    env.start();
    tests.run(name);
    $display("[tb] %0d cycles", ctl.cycle);
    $finish;
  end
endmodule
