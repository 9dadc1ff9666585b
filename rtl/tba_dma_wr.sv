// Descriptor status writer: one masked single-beat write per descriptor, two in flight.
module tba_dma_wr
  import tba_pkg::*;
  import tba_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [  N_CAR-1:0]                 i_req_valid,
    input  logic [  N_CAR-1:0][AXI_ADDR_W-1:0] i_req_addr,
    input  logic [  N_CAR-1:0][          31:0] i_req_data,
    input  logic [  N_CAR-1:0][   ENTRY_W-1:0] i_req_entry,
    output logic [  N_CAR-1:0]                 o_req_ack,
    output logic [  N_CAR-1:0]                 o_done,
    output logic [ENTRY_W-1:0]                 o_done_entry,

    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [           1:0] i_axi_bresp,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,

    output logic o_evt_bus_err,
    output logic o_busy
);

  localparam int unsigned OUT_W = 2;

  // ARBITRATION, ALTERNATING BETWEEN CARRIERS
  logic             prio_r;
  logic             aw_pend_r;
  logic             w_pend_r;
  logic [OUT_W-1:0] out_cnt_r;
  logic             can_issue;
  logic             pick;
  logic             issue;

  assign can_issue = !aw_pend_r && !w_pend_r && (out_cnt_r < OUT_W'(AXI_MAX_WRITES));
  assign pick = (i_req_valid[1] && (!i_req_valid[0] || prio_r));
  assign issue = can_issue && (|i_req_valid);

  always_comb begin
    o_req_ack = '0;
    o_req_ack[pick] = issue;
  end

  // AW AND W REGISTERS
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [          31:0] wword_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pend_r <= 1'b0;
      w_pend_r  <= 1'b0;
      prio_r    <= 1'b0;
    end else begin
      if (issue) begin
        aw_pend_r <= 1'b1;
        w_pend_r  <= 1'b1;
        prio_r    <= !pick;
      end else begin
        if (i_axi_awready) aw_pend_r <= 1'b0;
        if (i_axi_wready) w_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      awaddr_r <= i_req_addr[pick];
      wword_r  <= i_req_data[pick];
    end
  end

  // Valid and ready outputs are gated with the reset to be low in its first cycle too.
  assign o_axi_awvalid = aw_pend_r && i_rst_n;
  assign o_axi_awaddr  = awaddr_r;
  assign o_axi_awlen   = 8'd0;
  assign o_axi_awsize  = AXI_SIZE_16B;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awid    = AXI_ID_STATUS;
  assign o_axi_awcache = AXI_CACHE_RD;
  assign o_axi_awprot  = 3'd0;
  assign o_axi_wvalid  = w_pend_r && i_rst_n;
  assign o_axi_wdata   = {96'd0, wword_r};
  assign o_axi_wstrb   = STATUS_STRB;
  assign o_axi_wlast   = 1'b1;

  // WRITES IN FLIGHT, RESPONSES IN ORDER
  logic [AXI_MAX_WRITES-1:0]              tag_car_r;
  logic [AXI_MAX_WRITES-1:0][ENTRY_W-1:0] tag_entry_r;
  logic                                   tag_wr_r;
  logic                                   tag_rd_r;
  logic                                   bready_r;
  logic                                   bfire;

  assign bfire = i_axi_bvalid && o_axi_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_wr_r  <= 1'b0;
      tag_rd_r  <= 1'b0;
      out_cnt_r <= '0;
      bready_r  <= 1'b0;
    end else begin
      bready_r <= 1'b1;
      if (issue) tag_wr_r <= !tag_wr_r;
      if (bfire) tag_rd_r <= !tag_rd_r;
      out_cnt_r <= out_cnt_r + OUT_W'(issue) - OUT_W'(bfire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      tag_car_r[tag_wr_r]   <= pick;
      tag_entry_r[tag_wr_r] <= i_req_entry[pick];
    end
  end

  logic [  N_CAR-1:0] done_r;
  logic [ENTRY_W-1:0] done_entry_r;
  logic               evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      evt_r  <= 1'b0;
    end else begin
      done_r <= '0;
      if (bfire) done_r[tag_car_r[tag_rd_r]] <= 1'b1;
      evt_r <= bfire && (i_axi_bresp != AXI_RESP_OKAY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (bfire) done_entry_r <= tag_entry_r[tag_rd_r];
  end

  assign o_axi_bready  = bready_r && i_rst_n;
  assign o_done        = done_r;
  assign o_done_entry  = done_entry_r;
  assign o_evt_bus_err = evt_r;
  assign o_busy        = (out_cnt_r != '0) || aw_pend_r || w_pend_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> i_axi_bid == AXI_ID_STATUS)
  else $error("tba_dma_wr: write response with a foreign ID");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bfire |-> out_cnt_r != '0)
  else $error("tba_dma_wr: write response with no write in flight");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_axi_awvalid && !i_axi_awready) |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ))
  else $error("tba_dma_wr: AW changed before its handshake");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_axi_wvalid && !i_axi_wready) |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ))
  else $error("tba_dma_wr: W changed before its handshake");

  a_out_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_cnt_r <= OUT_W'(AXI_MAX_WRITES))
  else $error("tba_dma_wr: more than two writes in flight");
`endif

endmodule
