// Receive write master: antenna blocks to slot rings in DDR over an AXI4 write port.
module tba_rxdma
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_rxdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // blocks and beats from tba_rxpack
    input  logic                     i_blk_valid,
    input  rx_blk_t                  i_blk,
    output logic                     o_blk_ready,
    input  logic                     i_beat_valid,
    input  logic    [AXI_DATA_W-1:0] i_beat_data,
    input  logic                     i_beat_sat,    // with a block's last beat
    output logic                     o_beat_ready,

    // rings
    input  rx_ring_cfg_t [N_RING-1:0]                    i_ring_cfg,
    input  logic         [N_RING-1:0]                    i_ring_run,
    input  logic         [N_RING-1:0]                    i_ring_clr,
    input  logic         [N_RING-1:0][RX_RING_IDX_W-1:0] i_ring_cons,
    output logic         [N_RING-1:0][RX_RING_IDX_W-1:0] o_ring_prod,
    output logic         [N_RING-1:0][              1:0] o_ring_state,
    output logic         [N_RING-1:0][RX_RING_IDX_W-1:0] o_ring_err_slot,
    output logic         [N_RING-1:0][             31:0] o_ring_seq,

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

    output rx_slot_evt_t o_slot_evt,
    output logic         o_busy,
    output rx_evt_t      o_evt
);

  // RING INTERFACE SIGNALS
  logic      [      N_RING-1:0]                 ring_idle;
  logic      [      N_RING-1:0]                 try_slot;
  logic      [    DBYTES_W-1:0]                 try_dpad;
  slot_tag_t                                    try_tag;
  logic      [      N_RING-1:0]                 accept;
  logic      [      N_RING-1:0]                 next_blk;
  logic      [             1:0]                 blk_ant;
  logic      [      N_RING-1:0]                 keep;
  logic      [      N_RING-1:0]                 addr_valid;
  logic      [  AXI_ADDR_W-1:0]                 new_slot_addr;
  logic      [      N_RING-1:0][AXI_ADDR_W-1:0] slot_addr;
  logic      [      N_RING-1:0]                 blk_done;
  logic                                         done_lost;
  logic                                         done_sat;
  logic      [      N_RING-1:0]                 burst;
  logic      [      N_RING-1:0]                 hdr_req;
  slot_hdr_t [      N_RING-1:0]                 hdr;
  logic      [      N_RING-1:0]                 hdr_go;
  logic      [      N_RING-1:0]                 b_data;
  logic      [      N_RING-1:0]                 b_hdr;
  logic      [             1:0]                 b_ant;
  logic                                         b_err;
  logic      [      N_RING-1:0]                 evt_full;
  logic      [      N_RING-1:0]                 evt_size;
  // PRACH rings never raise a subframe interrupt
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      N_RING-1:0]                 pub_sf_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      N_RING-1:0]                 pub_prach;
  logic      [      N_RING-1:0]                 ring_err;
  logic      [      N_RING-1:0][  STRIDE_W-1:0] slot_stride;

  // WRITE BUFFER AND BURST QUEUE SIGNALS
  logic                                         wb_push;
  logic      [  AXI_DATA_W-1:0]                 wb_wdata;
  logic                                         wb_commit;
  logic                                         wb_drop;
  logic      [WBUF_LEVEL_W-1:0]                 wb_level;
  logic                                         wb_valid;
  logic      [  AXI_DATA_W-1:0]                 wb_rdata;
  logic                                         wb_ready;
  logic                                         bq_push;
  burst_t                                       bq_burst;
  logic      [  BQ_LEVEL_W-1:0]                 bq_level;
  logic                                         in_busy;
  logic                                         axi_busy;
  logic                                         evt_bus_err;

  // BLOCK INTAKE
  tba_rxdma_in u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_blk_valid (i_blk_valid),
      .i_blk       (i_blk),
      .o_blk_ready (o_blk_ready),
      .i_beat_valid(i_beat_valid),
      .i_beat_data (i_beat_data),
      .i_beat_sat  (i_beat_sat),
      .o_beat_ready(o_beat_ready),
      .i_ring_cfg  (i_ring_cfg),
      .i_ring_prod (o_ring_prod),
      .i_ring_idle (ring_idle),
      .o_try       (try_slot),
      .o_try_dpad  (try_dpad),
      .o_try_tag   (try_tag),
      .i_accept    (accept),
      .o_next      (next_blk),
      .o_ant       (blk_ant),
      .i_keep      (keep),
      .o_addr_valid(addr_valid),
      .o_slot_addr (new_slot_addr),
      .i_slot_addr (slot_addr),
      .o_blk_done  (blk_done),
      .o_done_lost (done_lost),
      .o_done_sat  (done_sat),
      .o_burst     (burst),
      .o_wb_push   (wb_push),
      .o_wb_data   (wb_wdata),
      .o_wb_commit (wb_commit),
      .o_wb_drop   (wb_drop),
      .i_wb_level  (wb_level),
      .o_bq_push   (bq_push),
      .o_bq_burst  (bq_burst),
      .i_bq_level  (bq_level),
      .o_busy      (in_busy)
  );

  // RINGS
  for (genvar r = 0; r < N_RING; r++) begin : g_ring
    tba_rxdma_ring u_ring (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (i_ring_cfg[r]),
        .i_run        (i_ring_run[r]),
        .i_clr        (i_ring_clr[r]),
        .i_cons       (i_ring_cons[r]),
        .i_flush      (i_flush),
        .i_try        (try_slot[r]),
        .i_try_dpad   (try_dpad),
        .i_try_tag    (try_tag),
        .o_accept     (accept[r]),
        .i_next       (next_blk[r]),
        .i_next_ant   (blk_ant),
        .o_keep       (keep[r]),
        .i_addr_valid (addr_valid[r]),
        .i_slot_addr  (new_slot_addr),
        .i_blk_done   (blk_done[r]),
        .i_done_ant   (blk_ant),
        .i_done_lost  (done_lost),
        .i_done_sat   (done_sat),
        .i_burst      (burst[r]),
        .i_hdr_go     (hdr_go[r]),
        .i_b_data     (b_data[r]),
        .i_b_hdr      (b_hdr[r]),
        .i_b_ant      (b_ant),
        .i_b_err      (b_err),
        .o_idle       (ring_idle[r]),
        .o_hdr_req    (hdr_req[r]),
        .o_hdr        (hdr[r]),
        .o_slot_addr  (slot_addr[r]),
        .o_prod       (o_ring_prod[r]),
        .o_state      (o_ring_state[r]),
        .o_err_slot   (o_ring_err_slot[r]),
        .o_seq        (o_ring_seq[r]),
        .o_evt_full   (evt_full[r]),
        .o_evt_size   (evt_size[r]),
        .o_pub_sf_done(pub_sf_done[r]),
        .o_pub_prach  (pub_prach[r]),
        .o_ring_err   (ring_err[r])
    );

    assign slot_stride[r] = i_ring_cfg[r].slot_stride;
  end

  // WRITE BUFFER
  tba_rxpack_fifo #(
      .DEPTH(WBUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_wbuf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (wb_push),
      .i_data  (wb_wdata),
      .i_commit(wb_commit),
      .i_drop  (wb_drop),
      .o_level (wb_level),
      .o_valid (wb_valid),
      .o_data  (wb_rdata),
      .i_ready (wb_ready)
  );

  // AXI CHANNELS
  tba_rxdma_axi u_axi (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bq_push    (bq_push),
      .i_bq_burst   (bq_burst),
      .o_bq_level   (bq_level),
      .i_hdr_req    (hdr_req),
      .i_hdr        (hdr),
      .i_slot_addr  (slot_addr),
      .i_slot_stride(slot_stride),
      .o_hdr_go     (hdr_go),
      .i_wb_valid   (wb_valid),
      .i_wb_data    (wb_rdata),
      .o_wb_ready   (wb_ready),
      .o_b_data     (b_data),
      .o_b_hdr      (b_hdr),
      .o_b_ant      (b_ant),
      .o_b_err      (b_err),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bresp  (i_axi_bresp),
      .i_axi_bid    (i_axi_bid),
      .o_evt_bus_err(evt_bus_err),
      .o_busy       (axi_busy)
  );

  // EVENTS
  always_comb begin
    o_evt           = '0;
    o_evt.ring_full = |evt_full;
    o_evt.slot_size = |evt_size;
    o_evt.bus_err   = evt_bus_err;
  end

  // Symbol rings are r = c, PRACH rings r = 2 + c
  always_comb begin
    o_slot_evt            = '0;
    o_slot_evt.sf_done    = pub_sf_done[N_CAR-1:0];
    o_slot_evt.prach_slot = |pub_prach;
    o_slot_evt.ring_err   = ring_err;
  end

  assign o_busy = in_busy || axi_busy || (wb_level != '0) || (ring_idle != '1);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Bursts whose address was accepted and whose response has not come, and
  // the lengths of AW and W bursts paired in order (W may lead its address)
  int unsigned aw_out;
  int unsigned w_beats;
  int unsigned aw_lens [$];
  int unsigned w_lens  [$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_out  <= 0;
      w_beats <= 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      aw_out <= aw_out + 32'(o_axi_awvalid && i_axi_awready) - 32'(i_axi_bvalid && o_axi_bready);
      if (o_axi_awvalid && i_axi_awready) aw_lens.push_back(32'(o_axi_awlen) + 1);
      if (o_axi_wvalid && i_axi_wready) begin
        if (o_axi_wlast) begin
          w_lens.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_lens.size() != 0 && w_lens.size() != 0) begin
        if (aw_lens[0] != w_lens[0])
          $error("tba_rxdma: burst of %0d W beats, AW said %0d", w_lens[0], aw_lens[0]);
        aw_lens.pop_front();
        w_lens.pop_front();
      end
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_axi_awvalid && !i_axi_awready) |=> o_axi_awvalid && $stable(
      {o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst, o_axi_awid, o_axi_awcache, o_axi_awprot}
  ))
  else $error("tba_rxdma: AW changed before its handshake");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_axi_wvalid && !i_axi_wready) |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ))
  else $error("tba_rxdma: W changed before its handshake");

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_out <= RX_MAX_WRITES)
  else $error("tba_rxdma: %0d bursts in flight", aw_out);

  a_burst_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axi_awvalid |-> (o_axi_awlen < 8'(AXI_MAX_BURST)) &&
                   ((32'(o_axi_awaddr[11:4]) + 32'(o_axi_awlen)) < PAGE_BEATS_4K) &&
                   (o_axi_awaddr[3:0] == 4'd0))
  else $error("tba_rxdma: burst of %0d beats at %h", o_axi_awlen + 1, o_axi_awaddr);

  a_bready :
  assert property (@(posedge i_clk) o_axi_bready == i_rst_n)
  else $error("tba_rxdma: BREADY low out of reset");

  a_blk_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_blk_ready && !o_beat_ready && !o_axi_awvalid &&
                   !o_axi_wvalid)
  else $error("tba_rxdma: transfer offered in reset");

  // A flush dropped while work is still owed can leave o_busy high for good
  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_flush && o_busy) |=> i_flush)
  else $error("tba_rxdma: flush dropped while the master is busy");
`endif

endmodule
