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
    input burst_t              i_commit_burst,

    // AXI engine, rings and intake, for the induction lemmas
    input logic   [        OUT_W-1:0]                 i_out_cnt,
    input burst_t [     BQ_DEPTH-1:0]                 i_bq,
    input logic   [              1:0]                 i_bq_rd,
    input logic   [   BQ_LEVEL_W-1:0]                 i_bq_level,
    input btag_t  [RX_MAX_WRITES-1:0]                 i_tq,
    input logic   [              2:0]                 i_tq_rd,
    input logic   [              2:0]                 i_tq_wr,
    input logic   [       N_RING-1:0][           2:0] i_phase,
    input logic   [       N_RING-1:0][    PEND_W-1:0] i_ring_pend,
    input logic   [       N_RING-1:0]                 i_fill_open,
    input logic   [       N_RING-1:0]                 i_fill_keep,
    input logic   [       N_RING-1:0][           1:0] i_fill_ant,
    input logic   [       N_RING-1:0]                 i_tag_prach,
    input logic   [       N_RING-1:0][AXI_ADDR_W-1:0] i_ring_slot_addr,
    input logic   [       N_RING-1:0][           1:0] i_run_d,
    input logic   [       N_RING-1:0]                 i_run_seen,
    input logic   [       N_RING-1:0][           1:0] i_err_age,
    input logic   [              2:0]                 i_in_state,
    input logic   [       RING_W-1:0]                 i_in_ring,
    input logic   [              4:0]                 i_addr_step,
    input logic   [RX_RING_IDX_W-1:0]                 i_prod_op,
    input logic   [             13:0]                 i_ss_op,
    input logic   [   AXI_ADDR_W-1:0]                 i_base_op,
    input logic   [             16:0]                 i_pp_lo,
    input logic   [             16:0]                 i_pp_hi,
    input logic   [             23:0]                 i_mul,
    input logic   [     STRIDE_W+1:0]                 i_bs_ant,
    input logic   [     STRIDE_W+1:0]                 i_off,
    input logic   [   AXI_ADDR_W-1:0]                 i_open_addr,
    input logic   [   AXI_ADDR_W-1:0]                 i_new_slot_addr,
    input logic   [   AXI_ADDR_W-1:0]                 i_blk_addr,
    input logic   [   AXI_ADDR_W-1:0]                 i_in_addr,
    input logic   [             12:0]                 i_in_left,
    input logic   [              6:0]                 i_in_cnt
);

  // MODEL
  logic                                       aw_new;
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
      .o_aw_new      (aw_new),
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

  // INDUCTION LEMMAS
  // The proof's lemmas on the model's slots, queues and run edges, at full
  // size.
  localparam logic [2:0] IN_IDLE = 3'd0;  // intake states by value
  localparam logic [2:0] IN_CALC = 3'd1;
  localparam logic [2:0] IN_DECIDE = 3'd2;
  localparam logic [2:0] IN_ADDR = 3'd3;
  localparam logic [2:0] IN_STREAM = 3'd5;

  btag_t tq_last;
  logic  aw_new_hdr;
  logic  aw_new_data;
  logic  in_first;

  assign tq_last     = i_tq[i_tq_wr-1'b1];
  assign aw_new_hdr  = aw_new && tq_last.hdr;
  assign aw_new_data = aw_new && !tq_last.hdr;
  assign in_first    = (i_blk_ant == 2'd0);

  a_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !live_r |-> (cq_level == '0) && (fl_level == '0) && (wl_level == '0) &&
                   (wd_level == '0) && (open == '0) && (u_model.addr_known_r == '0) &&
                   (halted == '0) && (i_bq_level == '0) && !i_awvalid && (i_out_cnt == '0) &&
                   (i_in_state == IN_IDLE))
  else $error("tba_rxdma: state not fresh in the first cycle out of reset");

  a_aw_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   u_model.aw_wait_r |-> i_awvalid && (u_model.aw_hdr_r == tq_last.hdr) &&
                   (u_model.aw_ring_r == tq_last.ring))
  else $error("tba_rxdma: held address not the tag FIFO's last entry");

  a_cq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_bq_level <= 3'd4) && (cq_level == 5'(i_bq_level) + 5'(aw_new_data)) &&
                   (u_model.cq_wr_r - u_model.cq_rd_r == cq_level[2:0]))
  else $error("tba_rxdma: %0d committed bursts, burst queue holds %0d", cq_level, i_bq_level);

  for (genvar i = 0; i < 8; i++) begin : g_lem_cq
    logic   [           2:0] offset;
    logic   [           1:0] bq_pos;
    burst_t                  entry;
    logic   [AXI_ADDR_W-1:0] slot_base;
    logic   [AXI_ADDR_W-1:0] slot_end;

    assign offset    = 3'(i) - u_model.cq_rd_r;
    assign bq_pos    = i_bq_rd + 2'(offset - 3'(aw_new_data));
    assign entry     = i_bq[bq_pos];
    assign slot_base = u_model.slot_addr_r[u_model.cq_r[i].ring];
    assign slot_end  = slot_base + AXI_ADDR_W'(i_ring_cfg[u_model.cq_r[i].ring].slot_stride);

    a_cq_aw :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((5'(offset) < cq_level) && aw_new_data && (offset == '0)) |->
                     (u_model.cq_r[i].addr == i_awaddr) && (u_model.cq_r[i].len == i_awlen) &&
                     (u_model.cq_r[i].ring == tq_last.ring))
    else $error("tba_rxdma: new data address not the oldest committed burst");

    a_cq_bq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((5'(offset) < cq_level) && !(aw_new_data && (offset == '0))) |->
                     (u_model.cq_r[i].addr == entry.addr) && (u_model.cq_r[i].len == entry.len) &&
                     (u_model.cq_r[i].ring == entry.ring))
    else $error("tba_rxdma: committed burst %0d not in the burst queue", i);

    a_cq_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (5'(offset) < cq_level) |->
                     (u_model.cq_r[i].addr >= slot_base + AXI_ADDR_W'(HDR_BYTES)) &&
                     ((AXI_ADDR_W + 1)'(u_model.cq_r[i].addr) +
                      (((AXI_ADDR_W + 1)'(u_model.cq_r[i].len) + 1'b1) << 4) <=
                      (AXI_ADDR_W + 1)'(slot_end)))
    else $error("tba_rxdma: committed burst at %h outside its slot", u_model.cq_r[i].addr);
  end

  for (genvar i = 0; i < 8; i++) begin : g_lem_fl
    logic [2:0] offset;

    assign offset = 3'(i) - u_model.fl_rd_r;

    a_fl_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (5'(offset) < fl_level) |->
                     (u_model.fl_r[i].hdr == i_tq[i].hdr) && (u_model.fl_r[i].ring == i_tq[i].ring))
    else $error("tba_rxdma: burst in flight %0d not the tag FIFO's", i);
  end

  for (genvar r = 0; r < N_RING; r++) begin : g_lem_slot
    slot_phase_e           phase;
    logic                  busy;
    logic                  held_new;
    logic                  addr_wait;
    logic [     N_ANT-1:0] done_exp;
    logic [           4:0] cq_cnt;
    logic [           4:0] fl_cnt;
    logic [           4:0] hdr_cnt;
    logic                  aw_wait_data;
    logic [AXI_ADDR_W-1:0] stride;
    logic [AXI_ADDR_W-1:0] slot_exp;
    logic [AXI_ADDR_W-1:0] blk_exp;
    logic [  AXI_ADDR_W:0] left_end;
    logic [           2:0] cq_pos;
    logic [           2:0] fl_pos;
    logic [           2:0] tq_pos;

    assign phase        = slot_phase_e'(i_phase[r]);
    assign busy         = (i_in_state >= IN_ADDR) && (i_in_state <= IN_STREAM) &&
                          (i_in_ring == RING_W'(r));
    assign held_new     = ((i_in_state == IN_CALC) || (i_in_state == IN_DECIDE)) &&
                          (i_in_ring == RING_W'(r));
    assign addr_wait    = (i_in_state == IN_ADDR) && (i_in_ring == RING_W'(r)) && in_first;
    assign done_exp     = 4'((5'd1 << (busy ? i_blk_ant : i_fill_ant[r])) - 5'd1);
    assign stride       = AXI_ADDR_W'(i_ring_cfg[r].slot_stride);
    assign slot_exp     = i_ring_cfg[r].base + AXI_ADDR_W'(idx[r]) * stride;
    assign blk_exp      = u_model.slot_addr_r[r] + AXI_ADDR_W'(HDR_BYTES) +
                          AXI_ADDR_W'(i_ring_cfg[r].block_stride) * AXI_ADDR_W'(i_blk_ant);
    assign left_end     = (AXI_ADDR_W + 1)'(i_in_addr) +
                          (((AXI_ADDR_W + 1)'(i_in_left) +
                            ((i_in_state == IN_STREAM) ? (AXI_ADDR_W + 1)'(i_in_cnt) : '0)) << 4);
    assign aw_wait_data = u_model.aw_wait_r && !u_model.aw_hdr_r &&
                          (u_model.aw_ring_r == RING_W'(r));

    always_comb begin
      cq_cnt  = '0;
      fl_cnt  = '0;
      hdr_cnt = '0;
      for (int unsigned k = 0; k < 8; k++) begin
        cq_pos = u_model.cq_rd_r + 3'(k);
        fl_pos = u_model.fl_rd_r + 3'(k);
        tq_pos = i_tq_rd + 3'(k);
        if ((5'(k) < cq_level) && (u_model.cq_r[cq_pos].ring == RING_W'(r))) begin
          cq_cnt = cq_cnt + 1'b1;
        end
        if ((5'(k) < fl_level) && !u_model.fl_r[fl_pos].hdr &&
            (u_model.fl_r[fl_pos].ring == RING_W'(r))) begin
          fl_cnt = fl_cnt + 1'b1;
        end
        if ((4'(k) < i_out_cnt) && i_tq[tq_pos].hdr && (i_tq[tq_pos].ring == RING_W'(r))) begin
          hdr_cnt = hdr_cnt + 1'b1;
        end
      end
    end

    // bursts owed by the ring and its one header
    a_fresh_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !live_r |-> (phase == SL_IDLE) && (i_ring_state[r] == RXR_STOPPED) &&
                     (i_ring_prod[r] == '0) && (pend[r] == '0) && (i_ring_pend[r] == '0))
    else $error("tba_rxdma: ring %0d not fresh in the first cycle out of reset", r);

    a_pend :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_ring_pend[r] == pend[r]) &&
                     (pend[r] == cq_cnt + 5'(aw_wait_data) + fl_cnt))
    else $error("tba_rxdma: ring %0d owes %0d data responses, %0d counted", r, i_ring_pend[r],
                pend[r]);

    a_hdr_cnt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_cnt == 5'(phase == SL_HDR))
    else $error("tba_rxdma: ring %0d has %0d headers in flight", r, hdr_cnt);

    // model slot against the ring phase
    a_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (phase == SL_IDLE) |-> (pend[r] == '0) && (!open[r] || dead[r]))
    else $error("tba_rxdma: ring %0d idle with a slot open", r);

    a_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (phase == SL_FILL) |->
                     open[r] && !dead[r] && !hdr_sent[r] && i_fill_keep[r] &&
                     (u_model.done_r[r] == done_exp) &&
                     (busy || (i_fill_open[r] && (i_fill_ant[r] != '0))))
    else $error("tba_rxdma: ring %0d filling, model slot disagrees", r);

    a_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (phase == SL_WAIT) |-> open[r] && !dead[r] && !hdr_sent[r] && complete[r])
    else $error("tba_rxdma: ring %0d waiting, model slot disagrees", r);

    a_hdr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (phase == SL_HDR) |->
                     open[r] && !dead[r] && complete[r] && (pend[r] == '0) &&
                     (hdr_sent[r] != (aw_new_hdr && (tq_last.ring == RING_W'(r)))))
    else $error("tba_rxdma: ring %0d header out, model slot disagrees", r);

    a_dead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (phase == SL_DRAIN) |-> open[r] && dead[r])
    else $error("tba_rxdma: ring %0d draining, model slot not cut", r);

    a_stopped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((i_ring_state[r] == RXR_STOPPED) || (i_ring_state[r] == RXR_ERROR)) |->
                     (phase == SL_IDLE))
    else $error("tba_rxdma: ring %0d stopped with a slot in progress", r);

    a_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (phase != SL_IDLE) |-> (i_tag_prach[r] == (r >= 2)))
    else $error("tba_rxdma: ring %0d slot of the wrong kind", r);

    // packer's antenna order against the ring's fill state
    a_fill_ant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_fill_open[r] |-> (i_fill_ant[r] != '0))
    else $error("tba_rxdma: ring %0d expects antenna 0 inside a slot", r);

    a_ant_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     held_new |->
                     ((ant_exp_r[r] == i_blk_ant + 1'b1) &&
                      (in_first || (i_fill_open[r] && (i_blk_ant == i_fill_ant[r])))) ||
                     ((ant_exp_r[r] == '0) && !i_fill_open[r]))
    else $error("tba_rxdma: ring %0d block of antenna %0d out of order", r, i_blk_ant);

    a_ant_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !held_new |->
                     (ant_exp_r[r] == '0) || (i_fill_open[r] && (ant_exp_r[r] == i_fill_ant[r])))
    else $error("tba_rxdma: ring %0d expects antenna %0d, packer %0d", r, i_fill_ant[r],
                ant_exp_r[r]);

    // producer index and slot address
    // Settings may change while a ring is stopped, so these two hold only
    // while it runs or has a slot in progress.
    a_prod :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((i_ring_state[r] == RXR_RUNNING) || (i_ring_state[r] == RXR_STOPPING)) |->
                     (11'(i_ring_prod[r]) < i_ring_cfg[r].slots))
    else $error("tba_rxdma: ring %0d PROD %0d beyond SLOTS", r, i_ring_prod[r]);

    a_idx :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (open[r] && !dead[r]) |-> (idx[r] == i_ring_prod[r]))
    else $error("tba_rxdma: ring %0d slot %0d open at PROD %0d", r, idx[r], i_ring_prod[r]);

    a_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open[r] |-> u_model.addr_known_r[r])
    else $error("tba_rxdma: ring %0d slot open without an address", r);

    a_slot_model :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (u_model.addr_known_r[r] && (phase != SL_IDLE)) |->
                     (11'(idx[r]) < i_ring_cfg[r].slots) && (u_model.slot_addr_r[r] == slot_exp))
    else $error("tba_rxdma: ring %0d model slot address off", r);

    a_slot_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((phase == SL_WAIT) || (phase == SL_HDR) ||
                      ((phase == SL_FILL) && !addr_wait)) |->
                     (i_ring_slot_addr[r] == u_model.slot_addr_r[r]))
    else $error("tba_rxdma: ring %0d slot address %h, model %h", r, i_ring_slot_addr[r],
                u_model.slot_addr_r[r]);

    a_mul_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     addr_wait |-> (i_prod_op == i_ring_prod[r]) &&
                     (i_base_op == i_ring_cfg[r].base) &&
                     (i_ss_op == i_ring_cfg[r].slot_stride[STRIDE_W-1:6]))
    else $error("tba_rxdma: ring %0d slot address operands off", r);

    a_mul_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (addr_wait && (i_addr_step[4:1] != '0)) |->
                     (i_pp_lo == 17'(i_ring_prod[r]) * 17'(i_ss_op[6:0])) &&
                     (i_pp_hi == 17'(i_ring_prod[r]) * 17'(i_ss_op[13:7])))
    else $error("tba_rxdma: ring %0d partial products off", r);

    a_mul :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (addr_wait && (i_addr_step[4:2] != '0)) |->
                     (i_mul == 24'(i_ring_prod[r]) * 24'(i_ss_op)))
    else $error("tba_rxdma: ring %0d slot product off", r);

    a_slot_new :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (addr_wait && (i_addr_step[4:3] != '0)) |->
                     (i_new_slot_addr == u_model.slot_addr_r[r]))
    else $error("tba_rxdma: ring %0d new slot address %h, model %h", r, i_new_slot_addr,
                u_model.slot_addr_r[r]);

    a_blk_ant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (busy && (i_in_state == IN_ADDR)) |->
                     (AXI_ADDR_W'(i_bs_ant) ==
                      blk_exp - u_model.slot_addr_r[r] - AXI_ADDR_W'(HDR_BYTES)))
    else $error("tba_rxdma: ring %0d antenna offset off", r);

    a_blk_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (busy && (i_in_state == IN_ADDR) && (i_addr_step[4:1] != '0)) |->
                     (AXI_ADDR_W'(i_off) == blk_exp - u_model.slot_addr_r[r]))
    else $error("tba_rxdma: ring %0d block offset off", r);

    a_open_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (busy && (i_in_state == IN_ADDR) && !in_first) |->
                     (i_open_addr == u_model.slot_addr_r[r]))
    else $error("tba_rxdma: ring %0d open slot address off", r);

    a_blk_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (busy && (i_in_state == IN_ADDR) &&
                      (in_first ? i_addr_step[4] : (i_addr_step[4:2] != '0))) |->
                     (i_blk_addr == blk_exp))
    else $error("tba_rxdma: ring %0d block address %h, %h expected", r, i_blk_addr, blk_exp);

    a_in_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (busy && (i_in_state != IN_ADDR)) |->
                     (i_in_addr >= u_model.slot_addr_r[r] + AXI_ADDR_W'(HDR_BYTES)) &&
                     (left_end <= (AXI_ADDR_W + 1)'(u_model.slot_addr_r[r] + stride)))
    else $error("tba_rxdma: ring %0d block runs past its slot", r);

    a_aw_hdr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (aw_new_hdr && (tq_last.ring == RING_W'(r))) |->
                     (phase == SL_HDR) && (i_awaddr == u_model.slot_addr_r[r]) &&
                     (i_awlen == 8'(HDR_BEATS - 1)))
    else $error("tba_rxdma: ring %0d header address %h, model %h", r, i_awaddr,
                u_model.slot_addr_r[r]);

    // header error: the ring leaves ERROR only on a rise the model saw
    a_run_prev :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) u_model.run_prev_r[r] == i_run_d[r][0])
    else $error("tba_rxdma: ring %0d run level history off", r);

    a_halt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     halted[r] |-> (i_ring_state[r] == RXR_ERROR))
    else $error("tba_rxdma: ring %0d out of ERROR before a run rise", r);

    a_halt_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (halted[r] && (i_err_age[r] != '0)) |-> !(i_run_d[r][0] && !i_run_d[r][1]))
    else $error("tba_rxdma: ring %0d halted over a run rise", r);

    a_halt_seen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (halted[r] && i_err_age[r][1]) |-> !(i_run_d[r][1] && !i_run_seen[r]))
    else $error("tba_rxdma: ring %0d halted over a delayed run rise", r);
  end

endmodule
