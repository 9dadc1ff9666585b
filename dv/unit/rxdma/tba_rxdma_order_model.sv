module tba_rxdma_order_model
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_rxdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // ring ports
    input rx_ring_cfg_t [N_RING-1:0]                    i_ring_cfg,
    input logic         [N_RING-1:0]                    i_ring_run,
    input logic         [N_RING-1:0]                    i_ring_clr,
    input logic         [N_RING-1:0][RX_RING_IDX_W-1:0] i_ring_prod,
    input logic         [N_RING-1:0][              1:0] i_ring_state,
    input logic         [N_RING-1:0][             31:0] i_ring_seq,

    // AXI write channels
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [           7:0] i_awlen,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic                  i_wlast,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [           1:0] i_bresp,

    // slot starts, finished blocks and committed bursts inside the master
    input logic   [N_RING-1:0] i_slot_start,
    input logic   [N_RING-1:0] i_blk_done,
    input logic   [       1:0] i_blk_ant,
    input logic                i_commit,
    input burst_t              i_commit_burst,

    // address presented for the first time and its kind
    output logic                    o_aw_new,
    output logic                    o_aw_data,
    output logic                    o_aw_hdr,
    output logic [      RING_W-1:0] o_aw_ring,
    output logic                    o_aw_stray,
    output logic                    o_aw_fire,
    output logic                    o_w_fire,
    output logic                    o_b_fire,
    output logic                    o_b_hdr,
    output logic [      RING_W-1:0] o_b_ring,
    output logic                    o_b_err,
    // queues
    output logic [             4:0] o_cq_level,     // committed, address not yet presented
    output logic [             4:0] o_fl_level,     // address taken, response not yet received
    output logic [             4:0] o_wl_level,     // address presented, W burst not yet complete
    output logic [             4:0] o_wd_level,     // W burst complete, response not yet received
    output logic [             7:0] o_w_beat,       // beats of the current W burst sent
    output logic [             7:0] o_wl_len,       // length of the W burst in progress
    // slots of each ring
    output logic [      N_RING-1:0] o_open,
    output logic [      N_RING-1:0] o_complete,     // every antenna block in
    output logic [      N_RING-1:0] o_dead,         // cut by a flush
    output logic [      N_RING-1:0] o_hdr_sent,     // header address presented
    output logic [N_RING-1:0][RX_RING_IDX_W-1:0] o_idx,
    output logic [N_RING-1:0][AXI_ADDR_W-1:0] o_slot_addr,
    output logic [N_RING-1:0][             4:0] o_pend,  // data bursts committed and not answered
    output logic [      N_RING-1:0] o_halted,       // header error, ring not yet restarted
    // previous cycle, for the producer index checks
    output logic [      N_RING-1:0] o_hdr_ok_d,
    output logic [      N_RING-1:0] o_hdr_err_d,
    output logic [      N_RING-1:0] o_clr_d,
    output logic [N_RING-1:0][RX_RING_IDX_W-1:0] o_prod_d,
    output logic [N_RING-1:0][RX_RING_IDX_W-1:0] o_next_d,
    output logic [N_RING-1:0][             31:0] o_seq_d,
    // flush drain
    output logic [             8:0] o_owned,
    output logic [            11:0] o_budget,       // owned flush cycles allowed before quiet
    output logic                    o_drained
);

  localparam int unsigned Q_DEPTH = 8;  // the master keeps at most eight bursts
  localparam int unsigned Q_W = 3;

  localparam int unsigned PROD_W = RX_RING_IDX_W + STRIDE_W;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [RING_W-1:0]     ring;
  } cq_t;

  typedef struct packed {
    logic              hdr;
    logic [RING_W-1:0] ring;
  } fl_t;

  // ADDRESS CLASSIFICATION
  // A new address is the oldest committed burst, or the header of a ring's
  // latest slot, or stray.
  cq_t [Q_DEPTH-1:0] cq_r;
  logic [Q_W-1:0] cq_wr_r;
  logic [Q_W-1:0] cq_rd_r;
  logic [4:0] cq_level_r;
  logic aw_wait_r;
  logic aw_hdr_r;
  logic [RING_W-1:0] aw_ring_r;
  logic [N_RING-1:0] addr_known_r;
  logic [N_RING-1:0][AXI_ADDR_W-1:0] slot_addr_r;
  logic [N_RING-1:0] hdr_hit;
  logic data_hit;
  logic aw_hdr;
  logic [RING_W-1:0] aw_ring;

  assign o_aw_new = i_awvalid && !aw_wait_r;
  assign o_aw_fire = i_awvalid && i_awready;
  assign o_w_fire = i_wvalid && i_wready;
  assign o_b_fire = i_bvalid && i_bready;
  assign data_hit = (cq_level_r != '0) && (i_awaddr == cq_r[cq_rd_r].addr) &&
                    (i_awlen == cq_r[cq_rd_r].len);

  always_comb begin
    aw_hdr  = aw_hdr_r;
    aw_ring = aw_ring_r;
    for (int unsigned r = 0; r < N_RING; r++) begin
      hdr_hit[r] = addr_known_r[r] && (i_awaddr == slot_addr_r[r]) &&
                   (i_awlen == 8'(HDR_BEATS - 1));
    end
    if (o_aw_new) begin
      aw_hdr  = !data_hit;
      aw_ring = cq_r[cq_rd_r].ring;
      if (!data_hit) begin
        aw_ring = '0;
        for (int unsigned r = 0; r < N_RING; r++) begin
          if (hdr_hit[r]) aw_ring = RING_W'(r);
        end
      end
    end
  end

  assign o_aw_data  = o_aw_new && data_hit;
  assign o_aw_hdr   = o_aw_new && !data_hit && (hdr_hit != '0);
  assign o_aw_stray = o_aw_new && !data_hit && (hdr_hit == '0);
  assign o_aw_ring  = aw_ring;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cq_wr_r    <= '0;
      cq_rd_r    <= '0;
      cq_level_r <= '0;
      aw_wait_r  <= 1'b0;
      aw_hdr_r   <= 1'b0;
      aw_ring_r  <= '0;
    end else begin
      if (i_commit) cq_wr_r <= cq_wr_r + 1'b1;
      if (o_aw_data) cq_rd_r <= cq_rd_r + 1'b1;
      cq_level_r <= cq_level_r + 5'(i_commit) - 5'(o_aw_data);
      aw_wait_r  <= i_awvalid && !i_awready;
      aw_hdr_r   <= aw_hdr;
      aw_ring_r  <= aw_ring;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      cq_r[cq_wr_r].addr <= i_commit_burst.addr;
      cq_r[cq_wr_r].len  <= i_commit_burst.len;
      cq_r[cq_wr_r].ring <= i_commit_burst.ring;
    end
  end

  assign o_cq_level = cq_level_r;

  // BURSTS IN FLIGHT, RESPONSES IN ADDRESS ORDER
  fl_t [Q_DEPTH-1:0] fl_r;
  logic [Q_W-1:0] fl_wr_r;
  logic [Q_W-1:0] fl_rd_r;
  logic [4:0] fl_level_r;
  fl_t fl_head;

  assign fl_head  = fl_r[fl_rd_r];
  assign o_b_hdr  = fl_head.hdr;
  assign o_b_ring = fl_head.ring;
  assign o_b_err  = (i_bresp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_wr_r    <= '0;
      fl_rd_r    <= '0;
      fl_level_r <= '0;
    end else begin
      if (o_aw_fire) fl_wr_r <= fl_wr_r + 1'b1;
      if (o_b_fire) fl_rd_r <= fl_rd_r + 1'b1;
      fl_level_r <= fl_level_r + 5'(o_aw_fire) - 5'(o_b_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_aw_fire) begin
      fl_r[fl_wr_r].hdr  <= aw_hdr;
      fl_r[fl_wr_r].ring <= aw_ring;
    end
  end

  assign o_fl_level = fl_level_r;

  // W BURSTS IN ADDRESS ORDER
  logic [Q_DEPTH-1:0][7:0] wl_r;
  logic [Q_W-1:0] wl_wr_r;
  logic [Q_W-1:0] wl_rd_r;
  logic [4:0] wl_level_r;
  logic [4:0] wd_level_r;
  logic [7:0] w_beat_r;
  logic w_end;

  assign w_end = o_w_fire && i_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wl_wr_r    <= '0;
      wl_rd_r    <= '0;
      wl_level_r <= '0;
      wd_level_r <= '0;
      w_beat_r   <= '0;
    end else begin
      if (o_aw_new) wl_wr_r <= wl_wr_r + 1'b1;
      if (w_end) wl_rd_r <= wl_rd_r + 1'b1;
      wl_level_r <= wl_level_r + 5'(o_aw_new) - 5'(w_end);
      wd_level_r <= wd_level_r + 5'(w_end) - 5'(o_b_fire);
      if (o_w_fire) w_beat_r <= i_wlast ? '0 : w_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_aw_new) wl_r[wl_wr_r] <= i_awlen;
  end

  assign o_wl_level = wl_level_r;
  assign o_wd_level = wd_level_r;
  assign o_w_beat   = w_beat_r;
  assign o_wl_len   = wl_r[wl_rd_r];

  // SLOTS
  logic [N_RING-1:0] open_r;
  logic [N_RING-1:0] dead_r;
  logic [N_RING-1:0] hdr_sent_r;
  logic [N_RING-1:0][N_ANT-1:0] done_r;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0] idx_r;
  logic [N_RING-1:0][4:0] pend_r;
  logic [N_RING-1:0] halted_r;
  logic [N_RING-1:0] run_prev_r;
  logic [N_RING-1:0] hdr_ok;
  logic [N_RING-1:0] hdr_err;
  logic [N_RING-1:0] clr_ok;
  logic [N_RING-1:0][RX_RING_IDX_W-1:0] idx_next;

  always_comb begin
    for (int unsigned r = 0; r < N_RING; r++) begin
      hdr_ok[r]   = o_b_fire && o_b_hdr && (o_b_ring == RING_W'(r)) && !o_b_err;
      hdr_err[r]  = o_b_fire && o_b_hdr && (o_b_ring == RING_W'(r)) && o_b_err;
      clr_ok[r]   = i_ring_clr[r] &&
                    ((i_ring_state[r] == RXR_STOPPED) || (i_ring_state[r] == RXR_ERROR));
      idx_next[r] = ((RX_RING_IDX_W + 1)'(idx_r[r]) + 1'b1 == i_ring_cfg[r].slots) ? '0 :
                    idx_r[r] + 1'b1;
      o_complete[r] = (done_r[r] == '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      dead_r       <= '0;
      hdr_sent_r   <= '0;
      done_r       <= '0;
      pend_r       <= '0;
      halted_r     <= '0;
      run_prev_r   <= '0;
      addr_known_r <= '0;
    end else begin
      run_prev_r <= i_ring_run;
      for (int unsigned r = 0; r < N_RING; r++) begin
        pend_r[r] <= pend_r[r] + 5'(i_commit && (i_commit_burst.ring == RING_W'(r))) -
                     5'(o_b_fire && !o_b_hdr && (o_b_ring == RING_W'(r)));
        if (i_slot_start[r]) begin
          open_r[r]       <= 1'b1;
          dead_r[r]       <= 1'b0;
          hdr_sent_r[r]   <= 1'b0;
          done_r[r]       <= '0;
          addr_known_r[r] <= 1'b1;
        end else begin
          if (i_blk_done[r]) done_r[r][i_blk_ant] <= 1'b1;
          if (i_flush && open_r[r] && !o_complete[r]) dead_r[r] <= 1'b1;
          if (o_aw_hdr && (aw_ring == RING_W'(r))) hdr_sent_r[r] <= 1'b1;
          if (hdr_ok[r] || hdr_err[r]) open_r[r] <= 1'b0;
        end
        if (hdr_err[r]) begin
          halted_r[r] <= 1'b1;
        end else if (i_ring_run[r] && !run_prev_r[r]) begin
          halted_r[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned r = 0; r < N_RING; r++) begin
      if (i_slot_start[r]) begin
        idx_r[r]       <= i_ring_prod[r];
        slot_addr_r[r] <= i_ring_cfg[r].base +
                          AXI_ADDR_W'(PROD_W'(i_ring_prod[r]) * PROD_W'(i_ring_cfg[r].slot_stride));
      end
    end
  end

  assign o_open      = open_r;
  assign o_dead      = dead_r;
  assign o_hdr_sent  = hdr_sent_r;
  assign o_idx       = idx_r;
  assign o_slot_addr = slot_addr_r;
  assign o_pend      = pend_r;
  assign o_halted    = halted_r;

  // PREVIOUS CYCLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hdr_ok_d  <= '0;
      o_hdr_err_d <= '0;
      o_clr_d     <= '0;
    end else begin
      o_hdr_ok_d  <= hdr_ok;
      o_hdr_err_d <= hdr_err;
      o_clr_d     <= clr_ok;
    end
    o_prod_d <= i_ring_prod;
    o_next_d <= idx_next;
    o_seq_d  <= i_ring_seq;
  end

  // FLUSH DRAIN
  // A flush cycle is the master's own unless it waits on the slave: an
  // address or a beat held by a low ready, or nothing presented while a
  // response is due. The budget taken in the flush's first cycle allows one
  // cycle per owed beat and three per owed address phase, the latter to
  // cover the load cycle and the write buffer's read latency.
  logic                    slave_wait;
  logic [8:0]              owned_r;
  logic                    flush_d_r;
  logic [N_RING-1:0]       hdr_owed;
  logic [3:0]              hdr_owed_cnt;
  logic [9:0]              owed_beats;
  logic [5:0]              owed_addr;
  logic [11:0]             budget;
  logic [11:0]             budget_r;
  logic [Q_W-1:0]          cq_pos;
  logic [Q_W-1:0]          wl_pos;

  assign slave_wait = (i_awvalid && !i_awready) || (i_wvalid && !i_wready) ||
                      (!i_awvalid && !i_wvalid && (fl_level_r != '0));

  always_comb begin
    hdr_owed_cnt = '0;
    for (int unsigned r = 0; r < N_RING; r++) begin
      hdr_owed[r]  = open_r[r] && o_complete[r] && !dead_r[r] && !hdr_sent_r[r];
      hdr_owed_cnt = hdr_owed_cnt + 4'(hdr_owed[r]);
    end
    owed_beats = 10'(hdr_owed_cnt) * 10'(HDR_BEATS) - 10'(w_beat_r);
    owed_addr  = 6'(cq_level_r) + 6'(hdr_owed_cnt) + 6'(i_awvalid);
    for (int unsigned k = 0; k < Q_DEPTH; k++) begin
      cq_pos = cq_rd_r + Q_W'(k);
      wl_pos = wl_rd_r + Q_W'(k);
      if (5'(k) < cq_level_r) owed_beats = owed_beats + 10'(cq_r[cq_pos].len) + 1'b1;
      if (5'(k) < wl_level_r) owed_beats = owed_beats + 10'(wl_r[wl_pos]) + 1'b1;
    end
    budget = 12'(owed_beats) + 12'(owed_addr) * 12'd3 + 12'd2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_d_r <= 1'b0;
      budget_r  <= '0;
    end else begin
      flush_d_r <= i_flush;
      if (i_flush && !flush_d_r) budget_r <= budget;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_flush) begin
      owned_r <= '0;
    end else if (!slave_wait && (owned_r != '1)) begin
      owned_r <= owned_r + 1'b1;
    end
  end

  assign o_owned   = owned_r;
  assign o_budget  = flush_d_r ? budget_r : budget;
  assign o_drained = i_flush && (12'(owned_r) >= o_budget);

endmodule
