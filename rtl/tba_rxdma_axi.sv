// AXI4 write channels of the receive write master: address issue, W beats, responses in issue order.
module tba_rxdma_axi
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_rxdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // data bursts from the intake
    input  logic                    i_bq_push,
    input  burst_t                  i_bq_burst,
    output logic   [BQ_LEVEL_W-1:0] o_bq_level,

    // slot headers
    input  logic      [N_RING-1:0]                 i_hdr_req,
    input  slot_hdr_t [N_RING-1:0]                 i_hdr,
    input  logic      [N_RING-1:0][AXI_ADDR_W-1:0] i_slot_addr,
    input  logic      [N_RING-1:0][  STRIDE_W-1:0] i_slot_stride,
    output logic      [N_RING-1:0]                 o_hdr_go,

    // write buffer
    input  logic                  i_wb_valid,
    input  logic [AXI_DATA_W-1:0] i_wb_data,
    output logic                  o_wb_ready,

    // responses to the rings
    output logic [N_RING-1:0] o_b_data,
    output logic [N_RING-1:0] o_b_hdr,
    output logic [       1:0] o_b_ant,
    output logic              o_b_err,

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

  localparam int unsigned BQ_PTR_W = $clog2(BQ_DEPTH);
  localparam int unsigned TQ_PTR_W = $clog2(RX_MAX_WRITES);

  typedef struct packed {
    logic              hdr;
    logic [RING_W-1:0] ring;
    logic [7:0]        len;
  } wjob_t;

  // BURST QUEUE
  burst_t [  BQ_DEPTH-1:0] bq_r;
  logic   [  BQ_PTR_W-1:0] bq_wr_r;
  logic   [  BQ_PTR_W-1:0] bq_rd_r;
  logic   [BQ_LEVEL_W-1:0] bq_level_r;
  logic                    bq_pop;
  burst_t                  bq_head;

  assign bq_head = bq_r[bq_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bq_wr_r    <= '0;
      bq_rd_r    <= '0;
      bq_level_r <= '0;
    end else begin
      if (i_bq_push) bq_wr_r <= bq_wr_r + 1'b1;
      if (bq_pop) bq_rd_r <= bq_rd_r + 1'b1;
      bq_level_r <= bq_level_r + BQ_LEVEL_W'(i_bq_push) - BQ_LEVEL_W'(bq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bq_push) bq_r[bq_wr_r] <= i_bq_burst;
  end

  assign o_bq_level = bq_level_r;

  // ADDRESS ISSUE
  // Headers go first. A burst counts as in flight from its address register
  // load to its response, which keeps the AXI count of eight with margin.
  logic                  aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [           7:0] aw_len_r;
  logic [     OUT_W-1:0] out_cnt_r;
  logic                  hdr_any;
  logic [    RING_W-1:0] hdr_ring;
  logic                  load;
  logic                  load_hdr;
  logic                  bfire;

  always_comb begin
    hdr_any  = (i_hdr_req != '0);
    hdr_ring = '0;
    for (int unsigned k = 0; k < N_RING; k++) begin
      if (i_hdr_req[N_RING-1-k]) hdr_ring = RING_W'(N_RING - 1 - k);
    end
  end

  assign bfire = i_axi_bvalid && o_axi_bready;
  assign load     = (!aw_valid_r || i_axi_awready) && (out_cnt_r < OUT_W'(RX_MAX_WRITES)) &&
                    (hdr_any || (bq_level_r != '0));
  assign load_hdr = load && hdr_any;
  assign bq_pop = load && !hdr_any;

  always_comb begin
    o_hdr_go           = '0;
    o_hdr_go[hdr_ring] = load_hdr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      out_cnt_r  <= '0;
    end else begin
      if (load) begin
        aw_valid_r <= 1'b1;
      end else if (i_axi_awready) begin
        aw_valid_r <= 1'b0;
      end
      out_cnt_r <= out_cnt_r + OUT_W'(load) - OUT_W'(bfire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      aw_addr_r <= load_hdr ? i_slot_addr[hdr_ring] : bq_head.addr;
      aw_len_r  <= load_hdr ? 8'(HDR_BEATS - 1) : bq_head.len;
    end
  end

  // Valid outputs are gated with the reset to be low in its first cycle too.
  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awaddr  = aw_addr_r;
  assign o_axi_awlen   = aw_len_r;
  assign o_axi_awsize  = RXD_SIZE;
  assign o_axi_awburst = RXD_INCR;
  assign o_axi_awid    = AXI_ID_RX;
  assign o_axi_awcache = RXD_CACHE;
  assign o_axi_awprot  = 3'd0;

  // BURSTS IN FLIGHT, IN ISSUE ORDER
  btag_t [RX_MAX_WRITES-1:0] tq_r;
  logic  [     TQ_PTR_W-1:0] tq_wr_r;
  logic  [     TQ_PTR_W-1:0] tq_rd_r;
  btag_t                     tq_new;
  btag_t                     tq_head;

  assign tq_new.hdr  = load_hdr;
  assign tq_new.ring = load_hdr ? hdr_ring : bq_head.ring;
  assign tq_new.ant  = load_hdr ? 2'd0 : bq_head.ant;
  assign tq_head     = tq_r[tq_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tq_wr_r <= '0;
      tq_rd_r <= '0;
    end else begin
      if (load) tq_wr_r <= tq_wr_r + 1'b1;
      if (bfire) tq_rd_r <= tq_rd_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) tq_r[tq_wr_r] <= tq_new;
  end

  // W SEQUENCE, one entry per address load
  wjob_t [RX_MAX_WRITES-1:0] wq_r;
  logic  [     TQ_PTR_W-1:0] wq_wr_r;
  logic  [     TQ_PTR_W-1:0] wq_rd_r;
  logic  [        OUT_W-1:0] wq_level_r;
  wjob_t                     wq_head;
  wjob_t                     wq_new;
  logic  [              7:0] w_idx_r;
  logic                      w_valid_r;
  logic  [   AXI_DATA_W-1:0] w_data_r;
  logic                      w_last_r;
  logic                      w_src;
  logic                      w_load;
  logic                      w_end;

  assign wq_new.hdr  = load_hdr;
  assign wq_new.ring = tq_new.ring;
  assign wq_new.len  = load_hdr ? 8'(HDR_BEATS - 1) : bq_head.len;
  assign wq_head     = wq_r[wq_rd_r];
  assign w_src       = (wq_level_r != '0) && (wq_head.hdr || i_wb_valid);
  assign w_load      = (!w_valid_r || i_axi_wready) && w_src;
  assign w_end       = w_load && (w_idx_r == wq_head.len);
  assign o_wb_ready  = w_load && !wq_head.hdr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_wr_r    <= '0;
      wq_rd_r    <= '0;
      wq_level_r <= '0;
      w_idx_r    <= '0;
      w_valid_r  <= 1'b0;
      w_last_r   <= 1'b0;
    end else begin
      if (load) wq_wr_r <= wq_wr_r + 1'b1;
      if (w_end) wq_rd_r <= wq_rd_r + 1'b1;
      wq_level_r <= wq_level_r + OUT_W'(load) - OUT_W'(w_end);
      if (w_load) w_idx_r <= w_end ? '0 : w_idx_r + 1'b1;
      if (w_load) w_last_r <= (w_idx_r == wq_head.len);
      if (w_load) begin
        w_valid_r <= 1'b1;
      end else if (i_axi_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) wq_r[wq_wr_r] <= wq_new;
    if (w_load) begin
      w_data_r <= wq_head.hdr ? hdr_beat(i_hdr[wq_head.ring], w_idx_r[1:0]) : i_wb_data;
    end
  end

  assign o_axi_wvalid = w_valid_r && i_rst_n;
  assign o_axi_wdata  = w_data_r;
  assign o_axi_wstrb  = '1;
  assign o_axi_wlast  = w_last_r;

  // RESPONSES
  // The response reaches its ring in the cycle it arrives, so PROD moves in
  // the next one.
  logic bus_err_r;

  assign o_axi_bready = i_rst_n;
  assign o_b_err      = (i_axi_bresp != AXI_RESP_OKAY);
  assign o_b_ant      = tq_head.ant;

  always_comb begin
    o_b_data = '0;
    o_b_hdr = '0;
    o_b_data[tq_head.ring] = bfire && !tq_head.hdr;
    o_b_hdr[tq_head.ring] = bfire && tq_head.hdr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_err_r <= 1'b0;
    end else begin
      bus_err_r <= bfire && o_b_err;
    end
  end

  assign o_evt_bus_err = bus_err_r;
  assign o_busy = aw_valid_r || (out_cnt_r != '0) || (bq_level_r != '0) || (wq_level_r != '0) ||
                  w_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> i_axi_bid == AXI_ID_RX)
  else $error("tba_rxdma_axi: write response with a foreign ID");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bfire |-> (out_cnt_r != '0))
  else $error("tba_rxdma_axi: write response with no burst in flight");

  a_bq_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bq_push |-> (bq_level_r < BQ_LEVEL_W'(BQ_DEPTH)))
  else $error("tba_rxdma_axi: burst queue overflow");

  // Every write lies inside the slot of its ring
  logic [AXI_ADDR_W-1:0] chk_addr;
  logic [AXI_ADDR_W-1:0] chk_base;
  logic [AXI_ADDR_W-1:0] chk_end;

  assign chk_addr = load_hdr ? i_slot_addr[hdr_ring] : bq_head.addr;
  assign chk_base = i_slot_addr[tq_new.ring];
  assign chk_end  = chk_addr + ((AXI_ADDR_W'(wq_new.len) + 1'b1) << 4);

  a_inside_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load |-> (chk_addr >= chk_base) &&
                   (chk_end <= chk_base + AXI_ADDR_W'(i_slot_stride[tq_new.ring])))
  else
    $error(
        "tba_rxdma_axi: write at %h outside slot %h of ring %0d", chk_addr, chk_base, tq_new.ring
    );
`endif

endmodule
