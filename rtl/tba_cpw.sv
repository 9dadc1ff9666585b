// Cyclic prefix insertion, windowing with overlap-add, gating and page reads for the eight streams.
module tba_cpw
  import tba_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  cyc_t                  i_out_time,
    input  logic                  i_locked,
    input  logic                  i_lock,
    input  logic                  i_out_sof,
    input  logic                  i_flush,
    // Only the window tables of the shared frame bank are read here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                  i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  i_play_valid,
    input  play_t                 i_play,
    output logic                  o_play_ready,
    output logic                  o_page_free_valid,
    output logic     [PAGE_W-1:0] o_page_free,
    output logic                  o_pool_rd_en,
    output logic     [PAGE_W-1:0] o_pool_rd_page,
    output logic     [       7:0] o_pool_rd_addr,
    input  logic                  i_pool_rd_valid,
    input  cplx16_t               i_pool_rd_data,
    output bb_beat_t              o_beat,
    output logic                  o_busy,
    output evt_t                  o_evt
);

  // PIPELINE PLAN
  // A sample for output time T is selected at T - AHEAD (stage 0) and leaves
  // the output register at T. Stage 3 issues the pool read, whose data comes
  // back in stage 3 + 1 + POOL_RD_LAT. The suffix RAM is read in stage 7 and
  // written in stage 8, so reads and writes of neighbouring slots never meet.
  localparam int unsigned AHEAD = 17;
  localparam int unsigned ST_ISSUE = 3;
  localparam int unsigned ST_DATA = ST_ISSUE + 1 + POOL_RD_LAT;  // 8
  localparam int unsigned ST_SFX_RD = ST_DATA - 1;
  localparam int unsigned ST_WIN = ST_DATA + 1;  // window inputs
  localparam int unsigned ST_OUT = AHEAD - 1;  // output register load
  localparam int unsigned N_ENTRY = 3;  // one playing and two waiting per stream
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned J_W = 12;
  localparam int unsigned W_MAX = WIN_TAPS;
  localparam logic [16:0] GAIN_ONE = 17'h08000;
  localparam int unsigned FRAME_POS_W = $clog2(FRAME_CYC);
  localparam int unsigned SFX_DEPTH = N_STREAM * W_MAX;

  typedef struct packed {
    cyc_t        t_start;
    logic [9:0]  cp_len;
    logic [11:0] gate_len;
    logic        last_tx;
    logic        zero;      // zero or late: gate only, data zero
    logic [6:0]  win_len;
    page_list_t  pages;
  } sym_t;

  // TIME BASE
  cyc_t ahead_r;  // output time of the sample selected in stage 0
  cyc_t deadline_r;  // handover deadline test: out_time + CPW_READAHEAD
  logic locked_r;

  always_ff @(posedge i_clk) begin
    ahead_r    <= i_out_time + cyc_t'(AHEAD + 1);
    deadline_r <= i_out_time + cyc_t'(CPW_READAHEAD + 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
    end else begin
      locked_r <= i_locked && !i_lock;
    end
  end

  // FRAME MARKER IN STAGE-0 TIME
  // The first frame after a lock starts at output time 0; later frames are
  // counted from there and checked against i_out_sof.
  logic [FRAME_POS_W-1:0] frame_pos_r;
  logic                   frame_synced_r;
  logic                   frame_start;
  logic                   sof_window;

  assign frame_start = frame_synced_r ? (frame_pos_r == '0) : (ahead_r == '0);
  assign sof_window  = frame_synced_r ? (frame_pos_r < FRAME_POS_W'(CYC_PER_TS)) : (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_pos_r    <= '0;
      frame_synced_r <= 1'b0;
    end else if (i_lock || !i_locked) begin
      frame_pos_r    <= '0;
      frame_synced_r <= 1'b0;
    end else begin
      if (frame_start) begin
        frame_pos_r    <= FRAME_POS_W'(1);
        frame_synced_r <= 1'b1;
      end else if (i_out_sof) begin
        frame_pos_r    <= FRAME_POS_W'(AHEAD + 1);
        frame_synced_r <= 1'b1;
      end else if (frame_pos_r == FRAME_POS_W'(FRAME_CYC - 1)) begin
        frame_pos_r <= '0;
      end else begin
        frame_pos_r <= frame_pos_r + 1'b1;
      end
    end
  end

  // SYMBOL QUEUES
  sym_t [N_STREAM-1:0][N_ENTRY-1:0]                    entry_r;
  logic [N_STREAM-1:0][N_ENTRY-1:0]                    playable_r;
  logic [N_STREAM-1:0][N_ENTRY-1:0][PAGES_PER_SYM-1:0] held_r;
  logic [N_STREAM-1:0][N_ENTRY-1:0][PAGES_PER_SYM-1:0] release_r;
  logic [N_STREAM-1:0][ENTRY_W-1:0]                    rd_ptr_r;
  logic [N_STREAM-1:0][ENTRY_W-1:0]                    wr_ptr_r;
  logic [N_STREAM-1:0][N_ENTRY-1:0]                    occupied;

  function automatic logic [ENTRY_W-1:0] next_entry(logic [ENTRY_W-1:0] index);
    return (index == ENTRY_W'(N_ENTRY - 1)) ? '0 : index + 1'b1;
  endfunction

  // Entry indexes never reach 3; reading 3 as entry 2 keeps every read inside the array
  function automatic logic [ENTRY_W-1:0] entry_sel(logic [ENTRY_W-1:0] index);
    return index[1] ? ENTRY_W'(N_ENTRY - 1) : {1'b0, index[0]};
  endfunction

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      for (int e = 0; e < N_ENTRY; e++) begin
        occupied[s][e] = playable_r[s][e] || (held_r[s][e] != '0) || (release_r[s][e] != '0);
      end
    end
  end

  // HANDOVER
  logic [STREAM_W-1:0] play_stream;
  logic                play_fire;
  logic                play_late;
  logic                play_drop;

  assign play_stream  = i_play.id.stream;
  assign o_play_ready = i_rst_n && !occupied[play_stream][entry_sel(wr_ptr_r[play_stream])];
  assign play_fire    = i_play_valid && o_play_ready;
  assign play_late    = $signed(i_play.t_start - deadline_r) < 0;
  assign play_drop    = i_flush;

  // SLOT PIPELINE, STAGE 0: head entry of the slot's stream
  logic                slot0;
  logic [STREAM_W-1:0] stream0;

  assign slot0   = locked_r && !ahead_r[0];
  assign stream0 = ahead_r[3:1];

  logic                s1_valid_r;
  logic [STREAM_W-1:0] s1_stream_r;
  logic [ ENTRY_W-1:0] s1_entry_r;
  logic                s1_head_r;
  sym_t                s1_sym_r;
  logic [        27:0] s1_time_r;  // output time in 30.72 Msps samples
  logic                s1_sof_r;
  logic                s1_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= slot0 && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_stream_r <= stream0;
    s1_entry_r  <= rd_ptr_r[stream0];
    s1_head_r   <= playable_r[stream0][entry_sel(rd_ptr_r[stream0])];
    s1_sym_r    <= entry_r[stream0][entry_sel(rd_ptr_r[stream0])];
    s1_time_r   <= ahead_r[31:4];
    s1_sof_r    <= sof_window;
    s1_frame_r  <= frame_start;
  end

  // STAGE 1: position in the symbol
  // Both times sit on the same 30.72 Msps phase, so the low four bits cancel
  logic [27:0] diff1;

  assign diff1 = s1_time_r - s1_sym_r.t_start[31:4];

  logic                      s2_valid_r;
  logic       [STREAM_W-1:0] s2_stream_r;
  logic       [ ENTRY_W-1:0] s2_entry_r;
  logic                      s2_head_r;
  logic       [         9:0] s2_cp_len_r;
  logic       [        11:0] s2_gate_len_r;
  logic                      s2_last_tx_r;
  logic                      s2_zero_r;
  page_list_t                s2_pages_r;
  logic                      s2_before_r;  // symbol not started
  logic                      s2_near_r;  // started less than 2^12 samples ago
  logic       [     J_W-1:0] s2_j_r;
  logic       [     J_W-1:0] s2_len_r;
  logic       [         6:0] s2_win_r;
  logic                      s2_sof_r;
  logic                      s2_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_stream_r   <= s1_stream_r;
    s2_entry_r    <= s1_entry_r;
    s2_head_r     <= s1_head_r;
    s2_cp_len_r   <= s1_sym_r.cp_len;
    s2_gate_len_r <= s1_sym_r.gate_len;
    s2_last_tx_r  <= s1_sym_r.last_tx;
    s2_zero_r     <= s1_sym_r.zero;
    s2_pages_r    <= s1_sym_r.pages;
    s2_before_r   <= diff1[27];
    s2_near_r     <= (diff1[27:12] == '0);
    s2_j_r        <= diff1[11:0];
    s2_len_r      <= J_W'(s1_sym_r.cp_len) + J_W'(NFFT);
    s2_win_r      <= (s1_sym_r.win_len > 7'(W_MAX)) ? 7'(W_MAX) : s1_sym_r.win_len;
    s2_sof_r      <= s1_sof_r;
    s2_frame_r    <= s1_frame_r;
  end

  // STAGE 2: sample classification
  logic [N_STREAM-1:0] chain_r;  // previous symbol ended at this slot and did not ramp down
  logic [N_STREAM-1:0] overlap_r;  // the playing symbol overlaps its predecessor's suffix

  logic                started2;
  logic                active2;
  logic                gate2;
  logic                window2;
  logic                overlap2;
  logic                ramp2;
  logic [     J_W-1:0] index2;
  logic [         5:0] to_gate_end2;
  logic [     J_W-1:0] win_ext2;

  assign started2     = s2_head_r && !s2_before_r;
  assign active2      = started2 && s2_near_r && (s2_j_r < s2_len_r);
  assign gate2        = active2 && (s2_j_r < s2_gate_len_r);
  assign window2      = active2 && (s2_j_r < J_W'(s2_win_r));
  assign overlap2     = window2 && ((s2_j_r == '0) ? chain_r[s2_stream_r] : overlap_r[s2_stream_r]);
  assign win_ext2     = s2_j_r + J_W'(s2_win_r);
  assign ramp2        = gate2 && s2_last_tx_r && (win_ext2 >= s2_gate_len_r);
  assign index2       = s2_j_r - J_W'(s2_cp_len_r);
  assign to_gate_end2 = 6'(s2_gate_len_r - s2_j_r - 1'b1);

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic                gate;
    logic                sof;
    logic                read;       // pool read issued
    logic                sfx_read;   // suffix needed for the overlap
    logic                sfx_write;  // body sample 0..63 goes to the suffix buffer
    logic [5:0]          sfx_addr;
    logic                window;
    logic                overlap;
    logic                ramp;
  } flags_t;

  logic                     s3_valid_r;
  flags_t                   s3_flags_r;
  logic       [ENTRY_W-1:0] s3_entry_r;
  logic                     s3_active_r;
  logic                     s3_first_r;
  logic                     s3_last_r;
  logic                     s3_expired_r;
  logic                     s3_gate_end_r;
  logic                     s3_last_tx_r;
  logic       [       10:0] s3_index_r;
  logic                     s3_body_r;
  page_list_t               s3_pages_r;
  logic       [        5:0] s3_rise_idx_r;
  logic       [        5:0] s3_fall_idx_r;
  logic       [        5:0] s3_ramp_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_flags_r.stream    <= s2_stream_r;
    s3_flags_r.gate      <= gate2;
    s3_flags_r.sof       <= s2_sof_r;
    s3_flags_r.read      <= gate2 && !s2_zero_r;
    s3_flags_r.sfx_read  <= overlap2;
    s3_flags_r.sfx_write <= active2 && (s2_j_r >= J_W'(s2_cp_len_r)) && (index2 < J_W'(W_MAX));
    s3_flags_r.sfx_addr  <= (s2_j_r >= J_W'(s2_cp_len_r)) ? index2[5:0] : s2_j_r[5:0];
    s3_flags_r.window    <= window2;
    s3_flags_r.overlap   <= overlap2;
    s3_flags_r.ramp      <= ramp2;
    s3_entry_r           <= s2_entry_r;
    s3_active_r          <= active2;
    s3_first_r           <= active2 && (s2_j_r == '0);
    s3_last_r            <= active2 && (s2_j_r == s2_len_r - 1'b1);
    s3_expired_r         <= started2 && (!s2_near_r || (s2_j_r >= s2_len_r - 1'b1));
    s3_gate_end_r        <= started2 && (!s2_near_r || (s2_j_r + 1'b1 >= s2_gate_len_r));
    s3_last_tx_r         <= s2_last_tx_r;
    s3_index_r           <= index2[10:0];
    s3_body_r            <= s2_j_r >= J_W'(s2_cp_len_r);
    s3_pages_r           <= s2_pages_r;
    s3_rise_idx_r        <= s2_j_r[5:0];
    s3_fall_idx_r        <= 6'(J_W'(s2_win_r) - s2_j_r - 1'b1);
    s3_ramp_idx_r        <= to_gate_end2;
  end

  // STAGE 3: pool read, page frees and queue updates
  logic                     normal_free3;
  logic [       PAGE_W-1:0] normal_page3;
  logic [PAGES_PER_SYM-1:0] normal_bit3;
  logic                     update3;

  assign update3      = s3_valid_r && !i_flush;
  assign normal_free3 = update3 && s3_flags_r.read && s3_body_r && (s3_index_r[7:0] == 8'hFF);
  assign normal_page3 = s3_pages_r[s3_index_r[10:8]];
  assign normal_bit3  = normal_free3 ? (PAGES_PER_SYM'(1) << s3_index_r[10:8]) : '0;

  logic              rd_en_r;
  logic [PAGE_W-1:0] rd_page_r;
  logic [       7:0] rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
    end else begin
      rd_en_r <= update3 && s3_flags_r.read;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_page_r <= normal_page3;
    rd_addr_r <= s3_index_r[7:0];
  end

  assign o_pool_rd_en   = rd_en_r;
  assign o_pool_rd_page = rd_page_r;
  assign o_pool_rd_addr = rd_addr_r;

  // Normal frees leave one cycle after their read request
  logic              normal_free4_r;
  logic [PAGE_W-1:0] normal_page4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normal_free4_r <= 1'b0;
    end else begin
      normal_free4_r <= normal_free3;
    end
    normal_page4_r <= normal_page3;
  end

  // Overlap state per stream
  // A symbol handed over after its start misses its first samples and the
  // suffix writes of body samples 0..63, so it never chains to its successor.
  logic [N_STREAM-1:0] whole_r;  // playing symbol was played from its first sample

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r   <= '0;
      overlap_r <= '0;
      whole_r   <= '0;
    end else if (i_flush || !locked_r) begin
      chain_r   <= '0;
      overlap_r <= '0;
      whole_r   <= '0;
    end else if (s3_valid_r) begin
      chain_r[s3_flags_r.stream] <= s3_last_r && !s3_last_tx_r && whole_r[s3_flags_r.stream];
      if (s3_first_r) begin
        overlap_r[s3_flags_r.stream] <= s3_flags_r.overlap;
        whole_r[s3_flags_r.stream]   <= 1'b1;
      end else if (!s3_active_r || s3_last_r) begin
        overlap_r[s3_flags_r.stream] <= 1'b0;
        whole_r[s3_flags_r.stream]   <= 1'b0;
      end
    end
  end

  // FREE SEQUENCER
  // Bulk releases (gate end, late symbol, flush) move one entry's release mask
  // at a time into the sequencer, lowest stream and entry first, which sends
  // one page per cycle left free by the normal frees.
  logic       [     STREAM_W-1:0] pick_stream;
  logic       [      ENTRY_W-1:0] pick_entry;
  logic                           pick_any;
  logic       [PAGES_PER_SYM-1:0] seq_mask_r;
  page_list_t                     seq_pages_r;
  logic                           seq_move;
  logic                           seq_emit;
  logic       [              2:0] seq_pick;

  always_comb begin
    pick_any    = 1'b0;
    pick_stream = '0;
    pick_entry  = '0;
    for (int s = N_STREAM - 1; s >= 0; s--) begin
      for (int e = N_ENTRY - 1; e >= 0; e--) begin
        if (release_r[s][e] != '0) begin
          pick_any    = 1'b1;
          pick_stream = STREAM_W'(s);
          pick_entry  = ENTRY_W'(e);
        end
      end
    end
  end

  assign seq_move = (seq_mask_r == '0) && pick_any;
  assign seq_emit = (seq_mask_r != '0) && !normal_free4_r;

  always_comb begin
    seq_pick = '0;
    for (int b = PAGES_PER_SYM - 1; b >= 0; b--) begin
      if (seq_mask_r[b]) seq_pick = 3'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_mask_r <= '0;
    end else if (seq_move) begin
      seq_mask_r <= release_r[pick_stream][entry_sel(pick_entry)];
    end else if (seq_emit) begin
      seq_mask_r[seq_pick] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_move) begin
      seq_pages_r <= entry_r[pick_stream][entry_sel(pick_entry)].pages;
    end
  end

  logic              free_valid_r;
  logic [PAGE_W-1:0] free_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= normal_free4_r || seq_emit;
    end
    free_page_r <= normal_free4_r ? normal_page4_r : seq_pages_r[seq_pick];
  end

  assign o_page_free_valid = free_valid_r;
  assign o_page_free       = free_page_r;

  // QUEUE STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      playable_r <= '0;
      held_r     <= '0;
      release_r  <= '0;
      rd_ptr_r   <= '0;
      wr_ptr_r   <= '0;
    end else begin
      for (int s = 0; s < N_STREAM; s++) begin
        logic stage3_playable;
        stage3_playable = playable_r[s][entry_sel(s3_entry_r)];
        for (int e = 0; e < N_ENTRY; e++) begin
          logic                     head3;
          logic [PAGES_PER_SYM-1:0] held_left;
          logic                     bulk;
          head3 = update3 && (s3_flags_r.stream == STREAM_W'(s)) && (s3_entry_r == ENTRY_W'(e))
                  && playable_r[s][e];
          held_left = held_r[s][e] & ~(head3 ? normal_bit3 : '0);
          bulk = i_flush || (head3 && (s3_gate_end_r || s3_expired_r));
          if (play_fire && (play_stream == STREAM_W'(s)) && (wr_ptr_r[s] == ENTRY_W'(e))) begin
            playable_r[s][e] <= !play_drop;
            held_r[s][e]     <= (i_play.zero || play_late || play_drop) ? '0 : '1;
            release_r[s][e]  <= (!i_play.zero && (play_late || play_drop)) ? '1 : '0;
          end else begin
            if (i_flush || (head3 && s3_expired_r)) begin
              playable_r[s][e] <= 1'b0;
            end
            held_r[s][e] <= bulk ? '0 : held_left;
            release_r[s][e] <= ((seq_move && (pick_stream == STREAM_W'(s)) && (pick_entry == ENTRY_W'(e)))
                                ? '0 : release_r[s][e]) | (bulk ? held_left : '0);
          end
        end
        if (play_fire && (play_stream == STREAM_W'(s)) && !play_drop) begin
          wr_ptr_r[s] <= next_entry(wr_ptr_r[s]);
        end
        if (i_flush) begin
          rd_ptr_r[s] <= wr_ptr_r[s];
        end else if (update3 && s3_expired_r && (s3_flags_r.stream == STREAM_W'(s))
                     && stage3_playable) begin
          rd_ptr_r[s] <= next_entry(rd_ptr_r[s]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (play_fire) begin
      entry_r[play_stream][wr_ptr_r[play_stream]] <= '{
          t_start: i_play.t_start,
          cp_len: i_play.cp_len,
          gate_len: i_play.gate_len,
          last_tx: i_play.last_tx,
          zero: i_play.zero || play_late,
          win_len: i_play.win_len,
          pages: i_play.pages
      };
    end
  end

  // WINDOW TABLES
  // Both carriers switch at the frame marker in stage 2, so every stream
  // uses the new table from its own sample 0 on. Until the first marker after
  // a lock the table follows the frame bank.
  logic [N_CAR-1:0][WIN_TAPS-1:0][15:0] table_r;

  always_ff @(posedge i_clk) begin
    if (!frame_synced_r || s2_frame_r) begin
      table_r <= i_cfg.win_coef;
    end
  end

  // Coefficient read, first level in stage 3, second in stage 4
  logic [2:0][ 7:0][15:0] coef_group_r;
  logic [2:0][ 2:0]       coef_high_r;
  logic [2:0][15:0]       coef_r;
  logic [2:0][ 5:0]       coef_idx3;
  logic                   carrier3;

  assign coef_idx3 = {s3_ramp_idx_r, s3_fall_idx_r, s3_rise_idx_r};
  assign carrier3  = s3_flags_r.stream[0];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 3; k++) begin
      for (int h = 0; h < 8; h++) begin
        coef_group_r[k][h] <= table_r[carrier3][8*h+32'(coef_idx3[k][2:0])];
      end
      coef_high_r[k] <= coef_idx3[k][5:3];
    end
    for (int k = 0; k < 3; k++) begin
      coef_r[k] <= coef_group_r[k][coef_high_r[k]];
    end
  end

  // FLAG PIPELINE, stage 3 to the output register
  flags_t [ST_OUT:ST_ISSUE+1] flags_r;
  logic   [ST_OUT:ST_ISSUE+1] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r[ST_ISSUE+1] <= update3;
      for (int k = ST_ISSUE + 2; k <= ST_OUT; k++) begin
        live_r[k] <= live_r[k-1] && !i_flush;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r[ST_ISSUE+1] <= s3_flags_r;
    for (int k = ST_ISSUE + 2; k <= ST_OUT; k++) begin
      flags_r[k] <= flags_r[k-1];
    end
  end

  // Gains for stage 5, delayed to the window inputs
  logic [16:0] gain_cur5;
  logic [16:0] gain_sfx5;
  logic [16:0] gain_ramp5;

  assign gain_cur5  = flags_r[5].window ? {1'b0, coef_r[0]} : GAIN_ONE;
  assign gain_sfx5  = flags_r[5].overlap ? {1'b0, coef_r[1]} : '0;
  assign gain_ramp5 = flags_r[5].ramp ? {1'b0, coef_r[2]} : GAIN_ONE;

  logic [ST_WIN-5-1:0][2:0][16:0] gain_r;

  always_ff @(posedge i_clk) begin
    gain_r[0] <= {gain_ramp5, gain_sfx5, gain_cur5};
    for (int k = 1; k < ST_WIN - 5; k++) begin
      gain_r[k] <= gain_r[k-1];
    end
  end

  // SUFFIX BUFFER
  logic                            sfx_en;
  logic                            sfx_we;
  logic    [$clog2(SFX_DEPTH)-1:0] sfx_addr;
  cplx16_t                         sfx_wdata;
  cplx16_t                         sfx_rdata;

  assign sfx_we = live_r[ST_DATA] && flags_r[ST_DATA].sfx_write;
  assign sfx_en = sfx_we || (live_r[ST_SFX_RD] && flags_r[ST_SFX_RD].sfx_read);
  assign sfx_addr  = sfx_we ? {flags_r[ST_DATA].stream, flags_r[ST_DATA].sfx_addr}
                            : {flags_r[ST_SFX_RD].stream, flags_r[ST_SFX_RD].sfx_addr};
  assign sfx_wdata = flags_r[ST_DATA].read ? i_pool_rd_data : '0;

  tba_ram_sp #(
      .DEPTH(SFX_DEPTH),
      .WIDTH(32)
  ) u_suffix (
      .i_clk  (i_clk),
      .i_en   (sfx_en),
      .i_we   (sfx_we),
      .i_addr (sfx_addr),
      .i_wdata(sfx_wdata),
      .o_rdata(sfx_rdata)
  );

  // WINDOW DATAPATH
  cplx16_t sample_r;
  cplx16_t suffix_r;
  cplx16_t windowed;
  logic    window_sat;

  always_ff @(posedge i_clk) begin
    sample_r <= (live_r[ST_DATA] && flags_r[ST_DATA].read) ? i_pool_rd_data : '0;
    suffix_r <= (live_r[ST_DATA] && flags_r[ST_DATA].sfx_read) ? sfx_rdata : '0;
  end

  tba_cpw_window u_window (
      .i_clk      (i_clk),
      .i_sample   (sample_r),
      .i_suffix   (suffix_r),
      .i_gain_cur (gain_r[ST_WIN-5-1][0]),
      .i_gain_sfx (gain_r[ST_WIN-5-1][1]),
      .i_gain_ramp(gain_r[ST_WIN-5-1][2]),
      .o_sample   (windowed),
      .o_sat      (window_sat)
  );

  // OUTPUT BEAT
  // Valid on every even output time while locked; the pipeline fills gate,
  // sof and data, which stay zero outside a symbol's gate.
  bb_beat_t beat_r;
  logic     out_gate;
  logic     out_sof;

  assign out_gate = live_r[ST_OUT] && flags_r[ST_OUT].gate;
  assign out_sof  = live_r[ST_OUT] && flags_r[ST_OUT].sof;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r.valid  <= i_locked && !i_lock && i_out_time[0];
      beat_r.stream <= i_out_time[3:1] + 1'b1;
      beat_r.gate   <= out_gate;
      beat_r.sof    <= out_sof;
      beat_r.iq     <= out_gate ? windowed : '0;
    end
  end

  assign o_beat = beat_r;

  // BUSY AND EVENTS
  logic busy_r;
  evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      evt_r  <= '0;
    end else begin
      busy_r         <= (held_r != '0) || (release_r != '0) || (seq_mask_r != '0) || normal_free4_r;
      evt_r          <= '0;
      evt_r.late_sym <= play_fire && play_late && !play_drop;
    end
  end

  assign o_busy = busy_r;
  assign o_evt  = evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_play_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_play_valid && !o_play_ready) |=> i_play_valid)
  else $error("tba_cpw: play offer withdrawn before it was taken");

  a_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    play_fire |-> (i_play.t_start[3:0] == 4'd0))
  else $error("tba_cpw: t_start %0d not on a 30.72 Msps sample", i_play.t_start);

  a_gate_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    play_fire |-> (32'(i_play.gate_len) <= 32'(i_play.cp_len) + NFFT))
  else $error("tba_cpw: gate longer than its symbol");

  a_read_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_r[ST_DATA] && flags_r[ST_DATA].read) |-> i_pool_rd_valid)
  else $error("tba_cpw: pool read data missing");

  a_beat_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_locked && i_out_time[0] && live_r[ST_OUT]) |-> (flags_r[ST_OUT].stream == i_out_time[3:1] + 1'b1))
  else $error("tba_cpw: slot pipeline out of step with the output time");

  a_sof_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_out_sof && frame_synced_r && i_locked && !i_lock) |-> (frame_pos_r == FRAME_POS_W'(AHEAD)))
  else $error("tba_cpw: frame marker out of step with i_out_sof");

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(normal_free3 && ((held_r[s3_flags_r.stream][s3_entry_r] & normal_bit3) == '0)))
  else $error("tba_cpw: normal free of a page not held");

  // Windows whose gains stay within one cannot exceed full scale
  a_window_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_r[ST_WIN] && (32'(gain_r[ST_WIN-5-1][0]) + 32'(gain_r[ST_WIN-5-1][1]) <= 32'h8000)
     && (32'(gain_r[ST_WIN-5-1][2]) <= 32'h8000)) |-> ##7 !window_sat)
  else $error("tba_cpw: window saturated with gains within one");

  for (genvar s = 0; s < N_STREAM; s++) begin : g_entry_range
    a_entry_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(rd_ptr_r[s]) < N_ENTRY) && (32'(wr_ptr_r[s]) < N_ENTRY))
    else $error("tba_cpw: stream %0d queue pointer beyond its entries", s);
  end
`endif

endmodule
