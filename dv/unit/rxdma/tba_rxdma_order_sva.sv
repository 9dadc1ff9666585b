module tba_rxdma_order_sva
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_rxdma_pkg::*;
#(
    parameter int unsigned DRAIN_CYC = 128  // owned flush cycles, whatever is owed
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // packer side
    input logic    i_blk_valid,
    input rx_blk_t i_blk,
    input logic    i_blk_ready,
    input logic    i_beat_ready,

    // rings
    input rx_ring_cfg_t [N_RING-1:0]                    i_ring_cfg,
    input logic         [N_RING-1:0]                    i_ring_run,
    input logic         [N_RING-1:0]                    i_ring_clr,
    input logic         [N_RING-1:0][RX_RING_IDX_W-1:0] i_ring_prod,
    input logic         [N_RING-1:0][              1:0] i_ring_state,
    input logic         [N_RING-1:0][             31:0] i_ring_seq,
    input rx_slot_evt_t                                 i_slot_evt,

    // AXI write channels
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [           7:0] i_awlen,
    input logic [           2:0] i_awsize,
    input logic [           1:0] i_awburst,
    input logic [  AXI_ID_W-1:0] i_awid,
    input logic [           3:0] i_awcache,
    input logic [           2:0] i_awprot,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic [AXI_STRB_W-1:0] i_wstrb,
    input logic                  i_wlast,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [           1:0] i_bresp,
    input logic [  AXI_ID_W-1:0] i_bid,

    // inside the master
    input logic   [N_RING-1:0] i_slot_start,
    input logic   [N_RING-1:0] i_blk_done,
    input logic   [       1:0] i_blk_ant,
    input logic                i_commit,
    input burst_t              i_commit_burst
);

  // MODEL
  logic                                       aw_data;
  logic                                       aw_hdr;
  logic [RING_W-1:0]                          aw_ring;
  logic                                       aw_stray;
  logic                                       w_fire;
  logic                                       b_fire;
  logic                                       b_hdr;
  logic [RING_W-1:0]                          b_ring;
  logic [       4:0]                          cq_level;
  logic [       4:0]                          fl_level;
  logic [       4:0]                          wl_level;
  logic [       4:0]                          wd_level;
  logic [       7:0]                          w_beat;
  logic [       7:0]                          wl_len;
  logic [N_RING-1:0]                          open;
  logic [N_RING-1:0]                          complete;
  logic [N_RING-1:0]                          dead;
  logic [N_RING-1:0]                          hdr_sent;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]       idx;
  logic [N_RING-1:0][              4:0]       pend;
  logic [N_RING-1:0]                          halted;
  logic [N_RING-1:0]                          hdr_ok_d;
  logic [N_RING-1:0]                          hdr_err_d;
  logic [N_RING-1:0]                          clr_d;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]       prod_d;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0]       next_d;
  logic [N_RING-1:0][             31:0]       seq_d;
  logic [       8:0]                          owned;
  logic [      11:0]                          budget;
  logic                                       drained;
  logic                                       live_r;

  tba_rxdma_order_model u_model (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_ring_cfg    (i_ring_cfg),
      .i_ring_run    (i_ring_run),
      .i_ring_clr    (i_ring_clr),
      .i_ring_prod   (i_ring_prod),
      .i_ring_state  (i_ring_state),
      .i_ring_seq    (i_ring_seq),
      .i_awvalid     (i_awvalid),
      .i_awready     (i_awready),
      .i_awaddr      (i_awaddr),
      .i_awlen       (i_awlen),
      .i_wvalid      (i_wvalid),
      .i_wready      (i_wready),
      .i_wlast       (i_wlast),
      .i_bvalid      (i_bvalid),
      .i_bready      (i_bready),
      .i_bresp       (i_bresp),
      .i_slot_start  (i_slot_start),
      .i_blk_done    (i_blk_done),
      .i_blk_ant     (i_blk_ant),
      .i_commit      (i_commit),
      .i_commit_burst(i_commit_burst),
      .o_aw_new      (),
      .o_aw_data     (aw_data),
      .o_aw_hdr      (aw_hdr),
      .o_aw_ring     (aw_ring),
      .o_aw_stray    (aw_stray),
      .o_aw_fire     (),
      .o_w_fire      (w_fire),
      .o_b_fire      (b_fire),
      .o_b_hdr       (b_hdr),
      .o_b_ring      (b_ring),
      .o_b_err       (),
      .o_cq_level    (cq_level),
      .o_fl_level    (fl_level),
      .o_wl_level    (wl_level),
      .o_wd_level    (wd_level),
      .o_w_beat      (w_beat),
      .o_wl_len      (wl_len),
      .o_open        (open),
      .o_complete    (complete),
      .o_dead        (dead),
      .o_hdr_sent    (hdr_sent),
      .o_idx         (idx),
      .o_slot_addr   (),
      .o_pend        (pend),
      .o_halted      (halted),
      .o_hdr_ok_d    (hdr_ok_d),
      .o_hdr_err_d   (hdr_err_d),
      .o_clr_d       (clr_d),
      .o_prod_d      (prod_d),
      .o_next_d      (next_d),
      .o_seq_d       (seq_d),
      .o_owned       (owned),
      .o_budget      (budget),
      .o_drained     (drained)
  );

  always_ff @(posedge i_clk) begin
    live_r <= i_rst_n;
  end

  // PACKER AND SLAVE, as the proof assumes them
  logic [      12:0]        beats_exp;
  logic [      12:0]        n_rb;
  logic [RING_W-1:0]        blk_ring;
  logic [       1:0]        blk_ant;
  logic [N_RING-1:0][1:0]   ant_exp_r;

  assign n_rb     = 13'(i_blk.job.n_rb);
  assign blk_ring = {i_blk.job.prach, stream_car(i_blk.job.stream)};
  assign blk_ant  = stream_ant(i_blk.job.stream);

  always_comb begin
    if (i_blk.job.lost) begin
      beats_exp = '0;
    end else if (i_blk.job.prach) begin
      beats_exp = (i_blk.job.n_rb[2:0] == 3'd4) ? 13'd35 : 13'd210;
    end else if (i_blk.job.comp) begin
      beats_exp = ((n_rb << 3) - n_rb + 13'd3) >> 2;
    end else begin
      beats_exp = (n_rb << 1) + n_rb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ant_exp_r <= '0;
    end else if (i_blk_valid && i_blk_ready) begin
      ant_exp_r[blk_ring] <= blk_ant + 1'b1;
    end
  end

  a_env_blk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_blk_valid && !i_blk_ready) |=> i_blk_valid && $stable(i_blk))
  else $error("tba_rxdma: block record withdrawn or changed before it was taken");

  a_env_blk_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid |-> (i_blk.beats == beats_exp))
  else $error("tba_rxdma: block of %0d beats, %0d expected", i_blk.beats, beats_exp);

  a_env_blk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_blk_valid && !i_flush) |-> (blk_ant == ant_exp_r[blk_ring]))
  else $error("tba_rxdma: ring %0d block of antenna %0d, %0d expected", blk_ring, blk_ant,
              ant_exp_r[blk_ring]);

  a_env_b_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bvalid |-> (fl_level != '0) && (wd_level != '0))
  else $error("tba_rxdma: write response before its burst's address and last beat");

  a_env_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> (i_bid == AXI_ID_RX))
  else $error("tba_rxdma: write response with ID %0d", i_bid);

  // SLOT ORDER
  a_no_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_stray)
  else $error("tba_rxdma: burst at %h is neither a committed burst nor a slot header", i_awaddr);

  a_b_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (b_fire && !b_hdr) |-> (pend[b_ring] != '0))
  else $error("tba_rxdma: data response for ring %0d with no burst committed", b_ring);

  a_publish_sf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_slot_evt.sf_done & ~(live_r ? hdr_ok_d[N_CAR-1:0] : '0)) == '0)
  else $error("tba_rxdma: subframe event without a header OKAY");

  a_publish_prach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_slot_evt.prach_slot |-> live_r && (hdr_ok_d[3:2] != '0))
  else $error("tba_rxdma: PRACH slot event without a header OKAY");

  for (genvar r = 0; r < N_RING; r++) begin : g_ring
    a_hdr_after_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (aw_hdr && (aw_ring == RING_W'(r))) |->
                     open[r] && complete[r] && !dead[r] && !hdr_sent[r] && (pend[r] == '0))
    else $error("tba_rxdma: ring %0d header before its slot's blocks and data responses", r);

    a_one_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_slot_start[r] |-> (!open[r] || dead[r]) && (pend[r] == '0))
    else $error("tba_rxdma: ring %0d slot started over an unfinished one", r);

    a_hdr_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (b_fire && b_hdr && (b_ring == RING_W'(r))) |-> open[r] && (i_ring_prod[r] == idx[r]))
    else $error("tba_rxdma: ring %0d header answered for slot %0d at PROD %0d", r, idx[r],
                i_ring_prod[r]);

    a_prod_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (live_r && clr_d[r]) |-> (i_ring_prod[r] == '0))
    else $error("tba_rxdma: ring %0d PROD not cleared", r);

    a_prod_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (live_r && !clr_d[r] && hdr_ok_d[r]) |->
                     (i_ring_prod[r] == next_d[r]) && (i_ring_seq[r] == seq_d[r] + 1'b1))
    else $error("tba_rxdma: ring %0d PROD %0d after a header OKAY, %0d expected", r,
                i_ring_prod[r], next_d[r]);

    a_prod_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (live_r && !clr_d[r] && !hdr_ok_d[r]) |->
                     (i_ring_prod[r] == prod_d[r]) && (i_ring_seq[r] == seq_d[r]))
    else $error("tba_rxdma: ring %0d PROD moved without a header OKAY", r);

    a_err_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (live_r && hdr_err_d[r]) |->
                     (i_ring_state[r] == RXR_ERROR) && (i_ring_prod[r] == prod_d[r]) &&
                     (i_ring_seq[r] == seq_d[r]) && !i_slot_evt.prach_slot &&
                     (i_slot_evt.sf_done == '0))
    else $error("tba_rxdma: ring %0d header error not stopped or published", r);

    a_err_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     halted[r] |-> !i_slot_start[r] && !((aw_data || aw_hdr) && (aw_ring == RING_W'(r))))
    else $error("tba_rxdma: ring %0d written after a header error", r);
  end

  // FLUSH DRAIN
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained |-> !i_awvalid && !i_wvalid)
  else $error("tba_rxdma: write presented %0d owned cycles into a flush", owned);

  a_drain_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> (budget <= 12'(DRAIN_CYC)))
  else $error("tba_rxdma: %0d owned flush cycles owed", budget);

  // AXI WRITE RULES
  a_w_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> (wl_level != '0))
  else $error("tba_rxdma: W beat ahead of its burst's address");

  a_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> (i_wlast == (w_beat == wl_len)))
  else $error("tba_rxdma: WLAST at beat %0d of a %0d-beat burst", w_beat, wl_len + 1);

  a_burst_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_awvalid |-> (i_awlen < 8'(AXI_MAX_BURST)) && (i_awaddr[3:0] == '0) &&
                   ((9'(i_awaddr[11:4]) + 9'(i_awlen)) < 9'(PAGE_BEATS_4K)))
  else $error("tba_rxdma: burst of %0d beats at %h", i_awlen + 1, i_awaddr);

  a_aw_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_awvalid |-> (i_awsize == RXD_SIZE) && (i_awburst == RXD_INCR) &&
                   (i_awid == AXI_ID_RX) && (i_awcache == RXD_CACHE) && (i_awprot == 3'd0))
  else $error("tba_rxdma: burst attributes off");

  a_w_strb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> (i_wstrb == '1))
  else $error("tba_rxdma: partial write strobe");

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fl_level <= 5'(RX_MAX_WRITES))
  else $error("tba_rxdma: %0d bursts in flight", fl_level);

  a_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (cq_level <= 5'd8) && (wl_level <= 5'd8) && (wd_level <= 5'd8))
  else $error("tba_rxdma: more than eight bursts owed");

  a_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bready)
  else $error("tba_rxdma: BREADY low out of reset");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_awvalid && !i_wvalid && !i_blk_ready &&
                   !i_beat_ready)
  else $error("tba_rxdma: transfer offered in reset");

endmodule
