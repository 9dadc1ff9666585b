// Formal harness of the receive write master: header order, producer index, header errors, flush drain and AXI write rules.
module tba_rxdma_fv
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_rxdma_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         i_flush,
    input logic                                         i_blk_valid,
    input rx_blk_t                                      i_blk,
    input logic                                         i_beat_valid,
    input logic                                         i_beat_sat,
    input rx_ring_cfg_t [N_RING-1:0]                    i_ring_cfg,
    input logic         [N_RING-1:0]                    i_ring_run,
    input logic         [N_RING-1:0]                    i_ring_clr,
    input logic         [N_RING-1:0][RX_RING_IDX_W-1:0] i_ring_cons,
    input logic                                         i_axi_awready,
    input logic                                         i_axi_wready,
    input logic                                         i_axi_bvalid,
    input logic         [              1:0]             i_axi_bresp,
    input logic         [     AXI_ID_W-1:0]             i_axi_bid
);

  localparam int unsigned DRAIN_CYC = 128;  // owned flush cycles, whatever is owed
  localparam int unsigned SLOTS_MAX = 3;
  localparam int unsigned STRIDE_MAX = 8192;
  localparam int unsigned BLOCK_MAX = 96;  // bytes of a 2-RB uncompressed block

  logic rst_n = 1'b0;
  logic live_r = 1'b0;  // a cycle out of reset lies behind

  always_ff @(posedge i_clk) begin
    rst_n  <= 1'b1;
    live_r <= rst_n;
  end

  // DESIGN
  logic                                         blk_ready;
  logic                                         beat_ready;
  logic         [N_RING-1:0][RX_RING_IDX_W-1:0] prod;
  logic         [N_RING-1:0][              1:0] state;
  logic         [N_RING-1:0][RX_RING_IDX_W-1:0] err_slot;
  logic         [N_RING-1:0][             31:0] seq;
  logic                                         awvalid;
  logic         [   AXI_ADDR_W-1:0]             awaddr;
  logic         [              7:0]             awlen;
  logic         [              2:0]             awsize;
  logic         [              1:0]             awburst;
  logic         [     AXI_ID_W-1:0]             awid;
  logic         [              3:0]             awcache;
  logic         [              2:0]             awprot;
  logic                                         wvalid;
  logic         [   AXI_DATA_W-1:0]             wdata;
  logic         [   AXI_STRB_W-1:0]             wstrb;
  logic                                         wlast;
  logic                                         bready;
  rx_slot_evt_t                                 slot_evt;
  logic                                         busy;
  rx_evt_t                                      evt;

  tba_rxdma u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_flush        (i_flush),
      .i_blk_valid    (i_blk_valid),
      .i_blk          (i_blk),
      .o_blk_ready    (blk_ready),
      .i_beat_valid   (i_beat_valid),
      .i_beat_data    ('0),
      .i_beat_sat     (i_beat_sat),
      .o_beat_ready   (beat_ready),
      .i_ring_cfg     (i_ring_cfg),
      .i_ring_run     (i_ring_run),
      .i_ring_clr     (i_ring_clr),
      .i_ring_cons    (i_ring_cons),
      .o_ring_prod    (prod),
      .o_ring_state   (state),
      .o_ring_err_slot(err_slot),
      .o_ring_seq     (seq),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awid     (awid),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (bready),
      .i_axi_bresp    (i_axi_bresp),
      .i_axi_bid      (i_axi_bid),
      .o_slot_evt     (slot_evt),
      .o_busy         (busy),
      .o_evt          (evt)
  );

  // MODEL
  logic                                    aw_new;
  logic                                    aw_data;
  logic                                    aw_hdr;
  logic [      RING_W-1:0]                 aw_ring;
  logic                                    aw_stray;
  logic                                    aw_fire;
  logic                                    w_fire;
  logic                                    b_fire;
  logic                                    b_hdr;
  logic [      RING_W-1:0]                 b_ring;
  logic                                    b_err;
  logic [             4:0]                 cq_level;
  logic [             4:0]                 fl_level;
  logic [             4:0]                 wl_level;
  logic [             4:0]                 wd_level;
  logic [             7:0]                 w_beat;
  logic [             7:0]                 wl_len;
  logic [      N_RING-1:0]                 open;
  logic [      N_RING-1:0]                 complete;
  logic [      N_RING-1:0]                 dead;
  logic [      N_RING-1:0]                 hdr_sent;
  logic [      N_RING-1:0][RX_RING_IDX_W-1:0] idx;
  logic [      N_RING-1:0][   AXI_ADDR_W-1:0] slot_addr;
  logic [      N_RING-1:0][              4:0] pend;
  logic [      N_RING-1:0]                 halted;
  logic [      N_RING-1:0]                 hdr_ok_d;
  logic [      N_RING-1:0]                 hdr_err_d;
  logic [      N_RING-1:0]                 clr_d;
  logic [      N_RING-1:0][RX_RING_IDX_W-1:0] prod_d;
  logic [      N_RING-1:0][RX_RING_IDX_W-1:0] next_d;
  logic [      N_RING-1:0][             31:0] seq_d;
  logic [             8:0]                 owned;
  logic [            11:0]                 budget;
  logic                                    drained;
  logic [      N_RING-1:0]                 slot_start;

  assign slot_start = u_dut.try_slot & u_dut.accept;

  tba_rxdma_order_model u_model (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_flush       (i_flush),
      .i_ring_cfg    (i_ring_cfg),
      .i_ring_run    (i_ring_run),
      .i_ring_clr    (i_ring_clr),
      .i_ring_prod   (prod),
      .i_ring_state  (state),
      .i_ring_seq    (seq),
      .i_awvalid     (awvalid),
      .i_awready     (i_axi_awready),
      .i_awaddr      (awaddr),
      .i_awlen       (awlen),
      .i_wvalid      (wvalid),
      .i_wready      (i_axi_wready),
      .i_wlast       (wlast),
      .i_bvalid      (i_axi_bvalid),
      .i_bready      (bready),
      .i_bresp       (i_axi_bresp),
      .i_slot_start  (slot_start),
      .i_blk_done    (u_dut.blk_done),
      .i_blk_ant     (u_dut.blk_ant),
      .i_commit      (u_dut.bq_push),
      .i_commit_burst(u_dut.bq_burst),
      .o_aw_new      (aw_new),
      .o_aw_data     (aw_data),
      .o_aw_hdr      (aw_hdr),
      .o_aw_ring     (aw_ring),
      .o_aw_stray    (aw_stray),
      .o_aw_fire     (aw_fire),
      .o_w_fire      (w_fire),
      .o_b_fire      (b_fire),
      .o_b_hdr       (b_hdr),
      .o_b_ring      (b_ring),
      .o_b_err       (b_err),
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
      .o_slot_addr   (slot_addr),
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

  // ENVIRONMENT
  rx_ring_cfg_t [N_RING-1:0] cfg_d;
  logic                      blk_wait_r;
  rx_blk_t                   blk_d;
  logic         [      12:0] beats_exp;
  logic         [      12:0] n_rb;
  logic         [RING_W-1:0] blk_ring;
  logic         [       1:0] blk_ant;
  logic         [N_RING-1:0][1:0] ant_exp_r;

  always_ff @(posedge i_clk) begin
    cfg_d      <= i_ring_cfg;
    blk_d      <= i_blk;
    blk_wait_r <= rst_n && i_blk_valid && !blk_ready;
  end

  assign n_rb = 13'(i_blk.job.n_rb);
  assign blk_ring = {i_blk.job.prach, stream_car(i_blk.job.stream)};
  assign blk_ant = stream_ant(i_blk.job.stream);

  // Antenna expected next in each ring, from antenna 0 again after a flush
  always_ff @(posedge i_clk) begin
    if (!rst_n || i_flush) begin
      ant_exp_r <= '0;
    end else if (i_blk_valid && blk_ready) begin
      ant_exp_r[blk_ring] <= blk_ant + 1'b1;
    end
  end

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

  always_comb begin
    // packer: a record is held until taken and carries its beat count
    if (blk_wait_r) assume (i_blk_valid && (i_blk == blk_d));
    if (i_blk_valid) assume (i_blk.beats == beats_exp);
    if (i_blk_valid && !i_flush) assume (blk_ant == ant_exp_r[blk_ring]);

    // slave: a response only for a burst whose address and data were taken
    if (i_axi_bvalid) assume ((fl_level != '0) && (wd_level != '0));
    if (i_axi_bvalid) assume (i_axi_bid == AXI_ID_RX);

    // cut down: symbol blocks of 1 or 2 RBs, PRACH slots of lost antennas
    if (i_blk_valid) assume (i_blk.job.prach ? i_blk.job.lost :
                             ((i_blk.job.n_rb == 7'd1) || (i_blk.job.n_rb == 7'd2)));

    // cut down: fixed settings, two or three slots, rings apart in order
    if (live_r) assume (i_ring_cfg == cfg_d);
    for (int unsigned r = 0; r < N_RING; r++) begin
      assume (i_ring_cfg[r].base[5:0] == '0);
      assume (i_ring_cfg[r].base < (AXI_ADDR_W'(1) << 32));
      assume (i_ring_cfg[r].slot_stride[5:0] == '0);
      assume (i_ring_cfg[r].block_stride[5:0] == '0);
      assume ((i_ring_cfg[r].slot_stride != '0) &&
              (i_ring_cfg[r].slot_stride <= STRIDE_W'(STRIDE_MAX)));
      assume (i_ring_cfg[r].block_stride <= STRIDE_W'(STRIDE_MAX));
      assume ((i_ring_cfg[r].slots >= 11'd2) && (i_ring_cfg[r].slots <= 11'(SLOTS_MAX)));
      assume (i_ring_cons[r] < 10'(i_ring_cfg[r].slots));
    end
    for (int unsigned r = 1; r < N_RING; r++) begin
      assume (i_ring_cfg[r].base >=
              i_ring_cfg[r-1].base + AXI_ADDR_W'(SLOTS_MAX * STRIDE_MAX));
    end

    // Room for the largest block after the last antenna's offset. The ring's
    // second size check passes settings whose limit is negative, and a later
    // antenna may carry more beats than the first here, so without this a
    // block can run past its slot.
    for (int unsigned r = 0; r < N_RING; r++) begin
      assume ((STRIDE_W + 2)'(i_ring_cfg[r].slot_stride) >=
              (STRIDE_W + 2)'(HDR_BYTES + BLOCK_MAX) +
              (STRIDE_W + 2)'(i_ring_cfg[r].block_stride) * (STRIDE_W + 2)'(N_ANT - 1));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // header only after every block and every data response of its slot
      p_no_stray : assert (!aw_stray);
      if (b_fire && !b_hdr) p_b_data_known : assert (pend[b_ring] != '0);

      // a slot is published only on its header OKAY
      p_publish_sf : assert ((slot_evt.sf_done & ~(live_r ? hdr_ok_d[N_CAR-1:0] : '0)) == '0);
      if (slot_evt.prach_slot) p_publish_prach : assert (live_r && (hdr_ok_d[3:2] != '0));

      // flush: quiet once the owed work is done, which is at most DRAIN_CYC
      if (drained) p_drain : assert (!awvalid && !wvalid);
      if (i_flush) p_drain_bound : assert (budget <= 12'(DRAIN_CYC));

      // AXI write rules
      if (wvalid) p_w_burst : assert (wl_level != '0);
      if (w_fire) p_w_last : assert (wlast == (w_beat == wl_len));
      if (awvalid) begin
        p_burst_4k :
        assert ((awlen < 8'(AXI_MAX_BURST)) && (awaddr[3:0] == '0) &&
                ((9'(awaddr[11:4]) + 9'(awlen)) < 9'(PAGE_BEATS_4K)));
        p_aw_fields :
        assert ((awsize == RXD_SIZE) && (awburst == RXD_INCR) && (awid == AXI_ID_RX) &&
                (awcache == RXD_CACHE) && (awprot == 3'd0));
      end
      if (wvalid) p_w_strb : assert (wstrb == '1);
      p_in_flight : assert (fl_level <= 5'(RX_MAX_WRITES));
      p_queues : assert ((cq_level <= 5'd8) && (wl_level <= 5'd8) && (wd_level <= 5'd8));
      p_bready : assert (bready);
    end else begin
      p_reset_quiet : assert (!awvalid && !wvalid && !blk_ready && !beat_ready);
    end
  end

  for (genvar r = 0; r < N_RING; r++) begin : g_ring
    always_comb begin
      if (rst_n) begin
        // header only after every block and every data response of its slot
        if (aw_hdr && (aw_ring == RING_W'(r))) begin
          p_hdr_after_data :
          assert (open[r] && complete[r] && !dead[r] && !hdr_sent[r] && (pend[r] == '0));
        end
        if (slot_start[r]) p_one_slot : assert ((!open[r] || dead[r]) && (pend[r] == '0));

        // producer index: by one on a header OKAY, in slot order
        if (b_fire && b_hdr && (b_ring == RING_W'(r))) begin
          p_hdr_slot : assert (open[r] && (prod[r] == idx[r]));
        end
        if (live_r) begin
          if (clr_d[r]) begin
            p_prod_clear : assert (prod[r] == '0);
          end else if (hdr_ok_d[r]) begin
            p_prod_step : assert ((prod[r] == next_d[r]) && (seq[r] == seq_d[r] + 1'b1));
          end else begin
            p_prod_hold : assert ((prod[r] == prod_d[r]) && (seq[r] == seq_d[r]));
          end
        end

        // header error: ring stopped, nothing published, no write until restart
        if (live_r && hdr_err_d[r]) begin
          p_err_stop :
          assert ((state[r] == RXR_ERROR) && (prod[r] == prod_d[r]) && (seq[r] == seq_d[r]) &&
                  !slot_evt.prach_slot && (slot_evt.sf_done == '0));
        end
        if (halted[r]) begin
          p_err_quiet :
          assert (!slot_start[r] && !((aw_data || aw_hdr) && (aw_ring == RING_W'(r))));
        end
      end
    end
  end

  // INDUCTION LEMMAS
  // They tie the model's queues to the AXI engine and the intake's burst to
  // its ring, for the AXI rules proved by induction.
  localparam logic [2:0] IN_IDLE = 3'd0;  // intake states by value
  localparam logic [2:0] IN_CALC = 3'd1;
  localparam logic [2:0] IN_DECIDE = 3'd2;
  localparam logic [2:0] IN_ADDR = 3'd3;
  localparam logic [2:0] IN_LEN = 3'd4;
  localparam logic [2:0] IN_STREAM = 3'd5;

  logic    [ 2:0] in_state;
  rx_blk_t        held;
  logic    [12:0] held_rb;
  logic    [12:0] held_exp;
  logic           w_end_held;  // last beat presented, W sequence already on the next burst

  assign in_state   = u_dut.u_in.state_r;
  assign held       = u_dut.u_in.blk_r;
  assign held_rb    = 13'(held.job.n_rb);
  assign w_end_held = u_dut.u_axi.w_valid_r && u_dut.u_axi.w_last_r;

  always_comb begin
    if (held.job.lost) begin
      held_exp = '0;
    end else if (held.job.prach) begin
      held_exp = (held.job.n_rb[2:0] == 3'd4) ? 13'd35 : 13'd210;
    end else if (held.job.comp) begin
      held_exp = ((held_rb << 3) - held_rb + 13'd3) >> 2;
    end else begin
      held_exp = (held_rb << 1) + held_rb;
    end
  end

  always_comb begin
    if (rst_n) begin
      // address, tag and W queues against the model
      h_levels :
      assert ((wl_level <= 5'd8) && (wd_level <= 5'd8) && (fl_level <= 5'd8) &&
              (u_dut.u_axi.wq_level_r <= 4'd8) && (u_dut.u_axi.out_cnt_r <= 4'd8));
      h_ptrs :
      assert ((u_dut.u_axi.wq_wr_r - u_dut.u_axi.wq_rd_r == u_dut.u_axi.wq_level_r[2:0]) &&
              (u_model.wl_wr_r - u_model.wl_rd_r == wl_level[2:0]) &&
              (u_model.fl_wr_r - u_model.fl_rd_r == fl_level[2:0]) &&
              (u_dut.u_axi.bq_wr_r - u_dut.u_axi.bq_rd_r == u_dut.u_axi.bq_level_r[1:0]));
      h_out : assert (u_dut.u_axi.out_cnt_r == 4'(fl_level) + 4'(u_dut.u_axi.aw_valid_r));
      h_tq_ptr :
      assert ((u_dut.u_axi.tq_rd_r == u_model.fl_rd_r) &&
              (u_dut.u_axi.tq_wr_r == u_model.fl_wr_r + 3'(u_dut.u_axi.aw_valid_r)));
      h_wq_ptr :
      assert ((u_dut.u_axi.wq_level_r + 4'(w_end_held) == 4'(wl_level) + 4'(aw_new)) &&
              (u_dut.u_axi.wq_wr_r == u_model.wl_wr_r + 3'(aw_new)) &&
              (u_dut.u_axi.wq_rd_r == u_model.wl_rd_r + 3'(w_end_held)));
      h_pres : assert (5'(fl_level) + 5'(awvalid) == 5'(wl_level) + 5'(wd_level) + 5'(aw_new));
      if (awvalid) h_aw_len : assert (u_dut.u_axi.aw_len_r == awlen);
      if (aw_new) h_wq_new : assert (u_dut.u_axi.wq_r[u_model.wl_wr_r].len == awlen);

      // W beat count
      if (w_end_held) begin
        h_w_idx_end : assert ((u_dut.u_axi.w_idx_r == '0) && (w_beat == wl_len));
      end else begin
        h_w_idx : assert (u_dut.u_axi.w_idx_r == w_beat + 8'(u_dut.u_axi.w_valid_r));
      end
      if (u_dut.u_axi.w_valid_r) begin
        h_w_valid : assert ((wl_level != '0) && (u_dut.u_axi.w_last_r == (w_beat == wl_len)));
      end
      if (wl_level != '0) h_w_beat : assert (w_beat <= wl_len);
      if (wl_level == '0) h_w_beat_idle : assert (w_beat == '0);

      // intake burst shape
      if (in_state != IN_IDLE) begin
        h_held :
        assert ((held.beats == held_exp) &&
                (held.job.prach ? held.job.lost :
                 ((held.job.n_rb == 7'd1) || (held.job.n_rb == 7'd2))));
      end
      if ((in_state == IN_DECIDE) || (in_state == IN_ADDR)) begin
        h_in_wait : assert (u_dut.u_in.left_r == held.beats);
      end
      if ((in_state == IN_LEN) || (in_state == IN_STREAM)) begin
        h_in_left :
        assert ((u_dut.u_in.left_r != '0) && !held.job.lost && (u_dut.u_in.addr_r[3:0] == '0));
      end
      if (in_state == IN_STREAM) begin
        h_in_len :
        assert ((u_dut.u_in.len_r != '0) && (u_dut.u_in.len_r <= 7'd64) &&
                (u_dut.u_in.cnt_r < u_dut.u_in.len_r) &&
                (13'(u_dut.u_in.len_r - u_dut.u_in.cnt_r) <= u_dut.u_in.left_r) &&
                ((9'(u_dut.u_in.addr_r[11:4]) + 9'(u_dut.u_in.len_r)) <= 9'd256));
      end
      if (u_dut.u_axi.aw_valid_r) begin
        h_aw_ok :
        assert ((u_dut.u_axi.aw_len_r < 8'd64) && (u_dut.u_axi.aw_addr_r[3:0] == '0) &&
                ((9'(u_dut.u_axi.aw_addr_r[11:4]) + 9'(u_dut.u_axi.aw_len_r)) < 9'd256));
      end
    end
  end

  for (genvar i = 0; i < 8; i++) begin : g_lem_wq
    logic [2:0] offset;

    assign offset = 3'(i) - u_model.wl_rd_r;

    always_comb begin
      if (rst_n && (5'(offset) < wl_level)) begin
        h_wq_len : assert (u_dut.u_axi.wq_r[i].len == u_model.wl_r[i]);
      end
    end
  end

  for (genvar i = 0; i < BQ_DEPTH; i++) begin : g_lem_bq
    logic   [1:0] offset;
    burst_t       entry;

    assign offset = 2'(i) - u_dut.u_axi.bq_rd_r;
    assign entry  = u_dut.u_axi.bq_r[i];

    always_comb begin
      if (rst_n && (3'(offset) < u_dut.u_axi.bq_level_r)) begin
        h_bq_shape :
        assert ((entry.len < 8'd64) && (entry.addr[3:0] == '0) &&
                ((9'(entry.addr[11:4]) + 9'(entry.len)) < 9'd256));
      end
    end
  end

  for (genvar r = 0; r < N_RING; r++) begin : g_lem_ring
    slot_phase_e phase;
    logic        addr_wait;  // first block of the ring still in its address steps
    logic        in_ring;

    assign phase     = u_dut.g_ring[r].u_ring.phase_r;
    assign in_ring   = (u_dut.u_in.ring == RING_W'(r));
    assign addr_wait = (in_state == IN_ADDR) && in_ring && u_dut.u_in.first;

    always_comb begin
      if (rst_n) begin
        h_phase : assert (phase <= SL_DRAIN);
        if (u_dut.g_ring[r].u_ring.fill_open_r && u_dut.g_ring[r].u_ring.fill_keep_r) begin
          h_fill_open : assert (phase == SL_FILL);
        end
        if ((in_state >= IN_ADDR) && (in_state <= IN_STREAM) && in_ring) begin
          h_in_fill :
          assert ((phase == SL_FILL) && u_dut.g_ring[r].u_ring.fill_keep_r &&
                  (u_dut.g_ring[r].u_ring.fill_ant_r == u_dut.u_in.ant + 1'b1) &&
                  (u_dut.g_ring[r].u_ring.fill_open_r == (u_dut.u_in.ant != 2'(N_ANT - 1))));
        end
        if ((phase == SL_WAIT) || (phase == SL_HDR) || ((phase == SL_FILL) && !addr_wait)) begin
          h_slot_addr : assert (u_dut.g_ring[r].u_ring.slot_addr_r[5:0] == '0);
        end
      end
    end
  end

  // ORDER LEMMAS
  // They tie the model's slots, queues and run edges to the ring phases, the
  // burst queue and the tag FIFO, for the order properties proved by
  // induction.

  // product of a stride field and a slot index below SLOTS_MAX
  function automatic logic [23:0] times_idx(logic [13:0] value, logic [RX_RING_IDX_W-1:0] index);
    return (index == '0) ? '0 : (index == 10'd1) ? 24'(value) : (24'(value) << 1);
  endfunction

  // block offset of an antenna, without a multiplier
  function automatic logic [STRIDE_W+1:0] times_ant(logic [STRIDE_W-1:0] value, logic [1:0] ant);
    logic [STRIDE_W+1:0] wide;
    wide = (STRIDE_W + 2)'(value);
    return (ant[1] ? (wide << 1) : '0) + (ant[0] ? wide : '0);
  endfunction

  btag_t tq_last;  // tag of the burst in the address register
  logic  aw_new_hdr;
  logic  aw_new_data;

  assign tq_last     = u_dut.u_axi.tq_r[u_dut.u_axi.tq_wr_r - 1'b1];
  assign aw_new_hdr  = aw_new && tq_last.hdr;
  assign aw_new_data = aw_new && !tq_last.hdr;

  always_comb begin
    if (rst_n) begin
      if (!live_r) begin
        h_fresh :
        assert ((cq_level == '0) && (fl_level == '0) && (wl_level == '0) && (wd_level == '0) &&
                (open == '0) && (u_model.addr_known_r == '0) && (halted == '0) &&
                (u_dut.u_axi.bq_level_r == '0) && !u_dut.u_axi.aw_valid_r &&
                (u_dut.u_axi.out_cnt_r == '0) && (in_state == IN_IDLE));
      end
      if (u_model.aw_wait_r) begin
        h_aw_wait :
        assert (u_dut.u_axi.aw_valid_r && (u_model.aw_hdr_r == tq_last.hdr) &&
                (u_model.aw_ring_r == tq_last.ring));
      end
      h_cq_level :
      assert ((u_dut.u_axi.bq_level_r <= 3'd4) &&
              (cq_level == 5'(u_dut.u_axi.bq_level_r) + 5'(aw_new_data)) &&
              (u_model.cq_wr_r - u_model.cq_rd_r == cq_level[2:0]));
    end
  end

  // committed bursts against the burst queue and the address register
  for (genvar i = 0; i < 8; i++) begin : g_lem_cq
    logic   [           2:0] offset;
    logic   [           1:0] bq_pos;
    burst_t                  entry;
    logic   [AXI_ADDR_W-1:0] slot_base;
    logic   [AXI_ADDR_W-1:0] slot_end;

    assign offset    = 3'(i) - u_model.cq_rd_r;
    assign bq_pos    = u_dut.u_axi.bq_rd_r + 2'(offset - 3'(aw_new_data));
    assign entry     = u_dut.u_axi.bq_r[bq_pos];
    assign slot_base = u_model.slot_addr_r[u_model.cq_r[i].ring];
    assign slot_end  = slot_base + AXI_ADDR_W'(i_ring_cfg[u_model.cq_r[i].ring].slot_stride);

    always_comb begin
      if (rst_n && (5'(offset) < cq_level)) begin
        if (aw_new_data && (offset == '0)) begin
          h_cq_aw :
          assert ((u_model.cq_r[i].addr == u_dut.u_axi.aw_addr_r) &&
                  (u_model.cq_r[i].len == u_dut.u_axi.aw_len_r) &&
                  (u_model.cq_r[i].ring == tq_last.ring));
        end else begin
          h_cq_bq :
          assert ((u_model.cq_r[i].addr == entry.addr) && (u_model.cq_r[i].len == entry.len) &&
                  (u_model.cq_r[i].ring == entry.ring));
        end
        h_cq_slot :
        assert ((u_model.cq_r[i].addr >= slot_base + AXI_ADDR_W'(HDR_BYTES)) &&
                ((AXI_ADDR_W + 1)'(u_model.cq_r[i].addr) +
                 (((AXI_ADDR_W + 1)'(u_model.cq_r[i].len) + 1'b1) << 4) <=
                 (AXI_ADDR_W + 1)'(slot_end)));
      end
    end
  end

  // bursts in flight against the tag FIFO
  for (genvar i = 0; i < 8; i++) begin : g_lem_fl
    logic [2:0] offset;

    assign offset = 3'(i) - u_model.fl_rd_r;

    always_comb begin
      if (rst_n && (5'(offset) < fl_level)) begin
        h_fl_tag :
        assert ((u_model.fl_r[i].hdr == u_dut.u_axi.tq_r[i].hdr) &&
                (u_model.fl_r[i].ring == u_dut.u_axi.tq_r[i].ring));
      end
    end
  end

  // slots of each ring
  for (genvar r = 0; r < N_RING; r++) begin : g_lem_slot
    slot_phase_e           phase;
    rx_ring_state_e        ring_state;
    logic                  busy;  // a block of the ring past its decision
    logic                  addr_wait;
    logic                  held_new;  // a block of the ring before its decision
    logic [N_ANT-1:0]      done_exp;
    logic [4:0]            cq_cnt;
    logic [4:0]            fl_cnt;
    logic [4:0]            hdr_cnt;
    logic                  aw_wait_data;
    logic [AXI_ADDR_W-1:0] stride;
    logic [AXI_ADDR_W-1:0] slot_exp;
    logic [AXI_ADDR_W-1:0] blk_exp;
    logic [  AXI_ADDR_W:0] left_end;
    logic [2:0]            cq_pos;
    logic [2:0]            fl_pos;
    logic [2:0]            tq_pos;

    assign phase      = u_dut.g_ring[r].u_ring.phase_r;
    assign ring_state = u_dut.g_ring[r].u_ring.state_r;
    assign busy       = (in_state >= IN_ADDR) && (in_state <= IN_STREAM) &&
                        (u_dut.u_in.ring == RING_W'(r));
    assign held_new   = ((in_state == IN_CALC) || (in_state == IN_DECIDE)) &&
                        (u_dut.u_in.ring == RING_W'(r));
    assign addr_wait  = (in_state == IN_ADDR) && (u_dut.u_in.ring == RING_W'(r)) &&
                        u_dut.u_in.first;
    assign done_exp   = 4'((5'd1 << (busy ? u_dut.u_in.ant : u_dut.g_ring[r].u_ring.fill_ant_r)) -
                           5'd1);
    assign stride     = AXI_ADDR_W'(i_ring_cfg[r].slot_stride);
    assign slot_exp   = i_ring_cfg[r].base + ((idx[r] == '0) ? '0 :
                        (idx[r] == 10'd1) ? stride : (stride << 1));
    assign blk_exp    = u_model.slot_addr_r[r] + AXI_ADDR_W'(HDR_BYTES) +
                        AXI_ADDR_W'(times_ant(i_ring_cfg[r].block_stride, u_dut.u_in.ant));
    assign left_end   = (AXI_ADDR_W + 1)'(u_dut.u_in.addr_r) +
                        (((AXI_ADDR_W + 1)'(u_dut.u_in.left_r) +
                          ((in_state == IN_STREAM) ? (AXI_ADDR_W + 1)'(u_dut.u_in.cnt_r) : '0))
                         << 4);
    assign aw_wait_data = u_model.aw_wait_r && !u_model.aw_hdr_r &&
                          (u_model.aw_ring_r == RING_W'(r));

    always_comb begin
      cq_cnt  = '0;
      fl_cnt  = '0;
      hdr_cnt = '0;
      for (int unsigned k = 0; k < 8; k++) begin
        cq_pos = u_model.cq_rd_r + 3'(k);
        fl_pos = u_model.fl_rd_r + 3'(k);
        tq_pos = u_dut.u_axi.tq_rd_r + 3'(k);
        if ((5'(k) < cq_level) && (u_model.cq_r[cq_pos].ring == RING_W'(r))) begin
          cq_cnt = cq_cnt + 1'b1;
        end
        if ((5'(k) < fl_level) && !u_model.fl_r[fl_pos].hdr &&
            (u_model.fl_r[fl_pos].ring == RING_W'(r))) begin
          fl_cnt = fl_cnt + 1'b1;
        end
        if ((4'(k) < u_dut.u_axi.out_cnt_r) && u_dut.u_axi.tq_r[tq_pos].hdr &&
            (u_dut.u_axi.tq_r[tq_pos].ring == RING_W'(r))) begin
          hdr_cnt = hdr_cnt + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        if (!live_r) begin
          h_fresh_ring :
          assert ((phase == SL_IDLE) && (ring_state == RXR_STOPPED) && (prod[r] == '0) &&
                  (pend[r] == '0) && (u_dut.g_ring[r].u_ring.pend_r == '0));
        end

        // bursts owed by the ring and its one header
        h_pend :
        assert ((u_dut.g_ring[r].u_ring.pend_r == pend[r]) &&
                (pend[r] == cq_cnt + 5'(aw_wait_data) + fl_cnt));
        h_hdr_cnt : assert (hdr_cnt == 5'(phase == SL_HDR));

        // model slot against the ring phase
        if (phase == SL_IDLE) h_idle : assert ((pend[r] == '0) && (!open[r] || dead[r]));
        if (phase == SL_FILL) begin
          h_fill :
          assert (open[r] && !dead[r] && !hdr_sent[r] && u_dut.g_ring[r].u_ring.fill_keep_r &&
                  (u_model.done_r[r] == done_exp) &&
                  (busy || (u_dut.g_ring[r].u_ring.fill_open_r &&
                            (u_dut.g_ring[r].u_ring.fill_ant_r != '0))));
        end
        if (phase == SL_WAIT) h_wait : assert (open[r] && !dead[r] && !hdr_sent[r] && complete[r]);
        if (phase == SL_HDR) begin
          h_hdr :
          assert (open[r] && !dead[r] && complete[r] && (pend[r] == '0) &&
                  (hdr_sent[r] != (aw_new_hdr && (tq_last.ring == RING_W'(r)))));
        end
        if (phase == SL_DRAIN) h_dead : assert (open[r] && dead[r]);
        if ((ring_state == RXR_STOPPED) || (ring_state == RXR_ERROR)) begin
          h_stopped : assert (phase == SL_IDLE);
        end
        if (phase != SL_IDLE) begin
          h_tag : assert (u_dut.g_ring[r].u_ring.tag_r.prach == (r >= 2));
        end

        // packer's antenna order against the ring's fill state
        if (u_dut.g_ring[r].u_ring.fill_open_r) begin
          h_fill_ant : assert (u_dut.g_ring[r].u_ring.fill_ant_r != '0);
        end
        if (held_new) begin
          h_ant_held :
          assert (((ant_exp_r[r] == u_dut.u_in.ant + 1'b1) &&
                   (u_dut.u_in.first || (u_dut.g_ring[r].u_ring.fill_open_r &&
                                         (u_dut.u_in.ant == u_dut.g_ring[r].u_ring.fill_ant_r)))) ||
                  ((ant_exp_r[r] == '0) && !u_dut.g_ring[r].u_ring.fill_open_r));
        end else begin
          h_ant_next :
          assert ((ant_exp_r[r] == '0) || (u_dut.g_ring[r].u_ring.fill_open_r &&
                                           (ant_exp_r[r] == u_dut.g_ring[r].u_ring.fill_ant_r)));
        end

        // producer index and slot address
        h_prod : assert (11'(prod[r]) < i_ring_cfg[r].slots);
        if (open[r] && !dead[r]) h_idx : assert (idx[r] == prod[r]);
        if (open[r]) h_known : assert (u_model.addr_known_r[r]);
        if (u_model.addr_known_r[r]) begin
          h_slot_model :
          assert ((11'(idx[r]) < i_ring_cfg[r].slots) && (u_model.slot_addr_r[r] == slot_exp));
        end
        if ((phase == SL_WAIT) || (phase == SL_HDR) || ((phase == SL_FILL) && !addr_wait)) begin
          h_slot_ring : assert (u_dut.g_ring[r].u_ring.slot_addr_r == u_model.slot_addr_r[r]);
        end
        if (addr_wait) begin
          h_mul_op :
          assert ((u_dut.u_in.prod_op_r == prod[r]) &&
                  (u_dut.u_in.base_op_r == i_ring_cfg[r].base) &&
                  (u_dut.u_in.ss_op_r == i_ring_cfg[r].slot_stride[STRIDE_W-1:6]));
          if (u_dut.u_in.addr_step_r[4:1] != '0) begin
            h_mul_part :
            assert ((u_dut.u_in.pp_lo_r == 17'(times_idx(u_dut.u_in.ss_op_r[6:0], prod[r]))) &&
                    (u_dut.u_in.pp_hi_r == 17'(times_idx(u_dut.u_in.ss_op_r[13:7], prod[r]))));
          end
          if (u_dut.u_in.addr_step_r[4:2] != '0) begin
            h_mul : assert (u_dut.u_in.mul_r == 24'(times_idx(u_dut.u_in.ss_op_r, prod[r])));
          end
          if (u_dut.u_in.addr_step_r[4:3] != '0) begin
            h_slot_new : assert (u_dut.u_in.slot_addr_r == u_model.slot_addr_r[r]);
          end
        end
        if (busy && (in_state == IN_ADDR)) begin
          h_blk_ant :
          assert (AXI_ADDR_W'(u_dut.u_in.bs_ant_r) ==
                  blk_exp - u_model.slot_addr_r[r] - AXI_ADDR_W'(HDR_BYTES));
          if (u_dut.u_in.addr_step_r[4:1] != '0) begin
            h_blk_off : assert (AXI_ADDR_W'(u_dut.u_in.off_r) == blk_exp - u_model.slot_addr_r[r]);
          end
          if (!u_dut.u_in.first) begin
            h_open_addr : assert (u_dut.u_in.open_addr_r == u_model.slot_addr_r[r]);
          end
          if (u_dut.u_in.first ? u_dut.u_in.addr_step_r[4] :
                                 (u_dut.u_in.addr_step_r[4:2] != '0)) begin
            h_blk_addr : assert (u_dut.u_in.blk_addr_r == blk_exp);
          end
        end
        if (busy && (in_state != IN_ADDR)) begin
          h_in_slot :
          assert ((u_dut.u_in.addr_r >= u_model.slot_addr_r[r] + AXI_ADDR_W'(HDR_BYTES)) &&
                  (u_dut.u_in.left_r <= 13'd6) &&
                  (left_end <= (AXI_ADDR_W + 1)'(u_model.slot_addr_r[r] + stride)));
        end
        if (aw_new_hdr && (tq_last.ring == RING_W'(r))) begin
          h_aw_hdr :
          assert ((phase == SL_HDR) && (u_dut.u_axi.aw_addr_r == u_model.slot_addr_r[r]) &&
                  (u_dut.u_axi.aw_len_r == 8'(HDR_BEATS - 1)));
        end

        // header error: the ring leaves ERROR only on a rise the model saw
        h_run_prev : assert (u_model.run_prev_r[r] == u_dut.g_ring[r].u_ring.run_d_r[0]);
        if (halted[r]) begin
          h_halt : assert (ring_state == RXR_ERROR);
          if (u_dut.g_ring[r].u_ring.err_age_r != '0) begin
            h_halt_rise :
            assert (!(u_dut.g_ring[r].u_ring.run_d_r[0] && !u_dut.g_ring[r].u_ring.run_d_r[1]));
          end
          if (u_dut.g_ring[r].u_ring.err_age_r[1]) begin
            h_halt_seen :
            assert (!(u_dut.g_ring[r].u_ring.run_d_r[1] && !u_dut.g_ring[r].u_ring.run_prev_r));
          end
        end
      end
    end
  end

  // COVER
  logic flush_work_r;  // writes were outstanding as the flush began

  always_ff @(posedge i_clk) begin
    if (!rst_n || !i_flush) begin
      flush_work_r <= 1'b0;
    end else if ((owned == '0) && ((fl_level != '0) || (cq_level != '0) || awvalid)) begin
      flush_work_r <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_publish : cover (live_r && (hdr_ok_d != '0) && !i_flush);
      c_err_stop : cover (live_r && (hdr_err_d != '0));
      c_drain : cover (i_flush && (12'(owned) >= budget) && (fl_level == '0) &&
                       (u_dut.u_axi.out_cnt_r == '0) && flush_work_r);
    end
  end

endmodule
