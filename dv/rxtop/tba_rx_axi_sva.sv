`timescale 1ns / 1ps

module tba_rx_axi_sva (
    input logic       clk,
    input logic       rst_n,
    tba_axi_if        axi,
    tba_axil_if       axil
);

  logic [1:0] out_of_reset;    // cycles since reset ended, saturating at 2
  logic       started = 1'b0;  // past the first edge of the simulation, where the flops start unknown

  always @(posedge clk) begin
    if (!rst_n) out_of_reset <= 2'd0;
    else if (out_of_reset != 2'd2) out_of_reset <= out_of_reset + 2'd1;
    started <= 1'b1;
  end

  // NO TRANSFER WHILE IN RESET
  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !(axi.awvalid && axi.awready) && !(axi.wvalid && axi.wready) && !(axi.bvalid && axi.bready) &&
      !(axil.awvalid && axil.awready) && !(axil.wvalid && axil.wready) && !(axil.bvalid && axil.bready) &&
      !(axil.arvalid && axil.arready) && !(axil.rvalid && axil.rready))
  else $error("[sva] transfer in a reset cycle");

  a_outputs_low_in_reset :
  assert property (@(posedge clk) (!rst_n && started) |->
      !axi.awvalid && !axi.wvalid && !axi.bready &&
      !axil.awready && !axil.wready && !axil.bvalid && !axil.arready && !axil.rvalid)
  else $error("[sva] a ready or valid output of the block is high in reset");

  a_bready_out_of_reset :
  assert property (@(posedge clk) (rst_n && out_of_reset == 2'd2) |-> axi.bready)
  else $error("[sva] BREADY low out of reset");

  a_known_controls :
  assert property (@(posedge clk) rst_n |-> !$isunknown({axi.awvalid, axi.wvalid, axi.bready,
      axil.awready, axil.wready, axil.bvalid, axil.arready, axil.rvalid}))
  else $error("[sva] unknown valid or ready of the block");

  // AW AND W STABLE UNTIL TAKEN
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (axi.awvalid && !axi.awready) |=>
      axi.awvalid && $stable(axi.awaddr) && $stable(axi.awlen) && $stable(axi.awsize) &&
      $stable(axi.awburst) && $stable(axi.awid) && $stable(axi.awcache) && $stable(axi.awprot))
  else $error("[sva] AW changed or dropped before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (axi.wvalid && !axi.wready) |=>
      axi.wvalid && $stable(axi.wdata) && $stable(axi.wstrb) && $stable(axi.wlast))
  else $error("[sva] W changed or dropped before WREADY");

  // BURST SHAPE
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) axi.awvalid |->
      axi.awsize == 3'd4 && axi.awburst == 2'b01 && axi.awid == 2'd0 && axi.awlen <= 8'd63 &&
      axi.awcache == 4'b0011 && axi.awprot == 3'd0 && axi.awaddr[3:0] == 4'd0 &&
      ({1'b0, axi.awaddr[11:0]} + 13'(({5'd0, axi.awlen} + 13'd1) << 4)) <= 13'd4096)
  else $error("[sva] AW %h len %0d size %0d burst %0d id %0d: not an allowed burst", axi.awaddr, axi.awlen,
              axi.awsize, axi.awburst, axi.awid);

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) axi.wvalid |-> axi.wstrb == 16'hFFFF)
  else $error("[sva] WSTRB %h", axi.wstrb);

  // REGISTER SLAVE RESPONSES HELD
  a_axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (axil.bvalid && !axil.bready) |=>
      axil.bvalid && $stable(axil.bresp))
  else $error("[sva] AXI4-Lite B changed before BREADY");

  a_axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (axil.rvalid && !axil.rready) |=>
      axil.rvalid && $stable(axil.rdata) && $stable(axil.rresp))
  else $error("[sva] AXI4-Lite R changed before RREADY");

endmodule
