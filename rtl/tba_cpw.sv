// Cyclic prefix insertion, windowing with overlap-add, gating and page reads for the eight streams.
module tba_cpw
  import tba_pkg::*;
  import tba_cpw_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  cyc_t                  i_out_time,
    input  logic                  i_locked,
    input  logic                  i_lock,
    input  logic                  i_out_sof,
    input  logic                  i_flush,
    input  tbl_wr_t               i_tbl_wr,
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
  localparam int unsigned ST_GAIN = 5;  // gains from the coefficient read
  localparam int unsigned ST_WIN = ST_DATA + 1;  // window inputs
  localparam int unsigned ST_OUT = AHEAD - 1;  // output register load
  localparam int unsigned J_W = 12;
  localparam int unsigned W_MAX = WIN_TAPS;
  localparam int unsigned FRAME_POS_W = $clog2(FRAME_CYC);
  localparam int unsigned SFX_DEPTH = N_STREAM * W_MAX;

  // TIME BASE
  cyc_t ahead_r;  // output time of the sample selected in stage 0
  logic locked_r;

  always_ff @(posedge i_clk) begin
    ahead_r <= i_out_time + cyc_t'(AHEAD + 1);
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

  // SLOT PIPELINE, STAGE 0: head entry of the slot's stream
  logic                       slot0;
  logic     [   STREAM_W-1:0] stream0;
  logic     [CPW_ENTRY_W-1:0] head_entry0;
  logic                       head_playable0;
  cpw_sym_t                   head_sym0;

  assign slot0   = locked_r && !ahead_r[0];
  assign stream0 = ahead_r[3:1];

  logic                       s1_valid_r;
  logic     [   STREAM_W-1:0] s1_stream_r;
  logic     [CPW_ENTRY_W-1:0] s1_entry_r;
  logic                       s1_head_r;
  cpw_sym_t                   s1_sym_r;
  logic     [           27:0] s1_time_r;  // output time in 30.72 Msps samples
  logic                       s1_sof_r;
  logic                       s1_synced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= slot0 && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_stream_r <= stream0;
    s1_entry_r  <= head_entry0;
    s1_head_r   <= head_playable0;
    s1_sym_r    <= head_sym0;
    s1_time_r   <= ahead_r[31:4];
    s1_sof_r    <= sof_window;
    s1_synced_r <= frame_synced_r;
  end

  // STAGE 1: position in the symbol
  // Both times sit on the same 30.72 Msps phase, so the low four bits cancel
  logic [27:0] diff1;

  assign diff1 = s1_time_r - s1_sym_r.t_start[31:4];

  logic                         s2_valid_r;
  logic       [   STREAM_W-1:0] s2_stream_r;
  logic       [CPW_ENTRY_W-1:0] s2_entry_r;
  logic                         s2_head_r;
  logic       [            9:0] s2_cp_len_r;
  logic       [           11:0] s2_gate_len_r;
  logic                         s2_last_tx_r;
  logic                         s2_zero_r;
  page_list_t                   s2_pages_r;
  logic                         s2_before_r;  // symbol not started
  logic                         s2_near_r;  // started less than 2^12 samples ago
  logic       [        J_W-1:0] s2_j_r;
  logic       [        J_W-1:0] s2_len_r;
  logic       [            6:0] s2_win_r;
  logic                         s2_sof_r;
  logic                         s2_synced_r;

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
    s2_synced_r   <= s1_synced_r;
  end

  // STAGE 2: sample classification
  logic [N_STREAM-1:0] chain_r;  // previous symbol ended at this slot and did not ramp down
  logic [N_STREAM-1:0] overlap_r;  // the playing symbol overlaps its predecessor's suffix
  logic [N_STREAM-1:0] whole_r;  // playing symbol was played from its first sample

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

  logic                         s3_valid_r;
  flags_t                       s3_flags_r;
  logic       [CPW_ENTRY_W-1:0] s3_entry_r;
  logic                         s3_active_r;
  logic                         s3_first_r;
  logic                         s3_last_r;
  logic                         s3_expired_r;
  logic                         s3_gate_end_r;
  logic                         s3_last_tx_r;
  logic       [           10:0] s3_index_r;
  logic                         s3_body_r;
  page_list_t                   s3_pages_r;
  logic       [            5:0] s3_rise_idx_r;
  logic       [            5:0] s3_fall_idx_r;
  logic       [            5:0] s3_ramp_idx_r;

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
  logic              normal_free3;
  logic [PAGE_W-1:0] normal_page3;
  logic              update3;

  assign update3      = s3_valid_r && !i_flush;
  assign normal_free3 = update3 && s3_flags_r.read && s3_body_r && (s3_index_r[7:0] == 8'hFF);
  assign normal_page3 = s3_pages_r[s3_index_r[10:8]];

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

  // Overlap state per stream
  // A symbol handed over after its start misses its first samples and the
  // suffix writes of body samples 0..63, so it never chains to its successor.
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

  // SYMBOL QUEUES AND PAGE FREES
  logic late_taken;

  tba_cpw_queue u_queue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_time       (i_out_time),
      .i_flush          (i_flush),
      .i_play_valid     (i_play_valid),
      .i_play           (i_play),
      .o_play_ready     (o_play_ready),
      .o_late_taken     (late_taken),
      .i_head_stream    (stream0),
      .o_head_entry     (head_entry0),
      .o_head_playable  (head_playable0),
      .o_head_sym       (head_sym0),
      .i_update         (update3),
      .i_update_stream  (s3_flags_r.stream),
      .i_update_entry   (s3_entry_r),
      .i_update_gate_end(s3_gate_end_r),
      .i_update_expired (s3_expired_r),
      .i_normal_free    (normal_free3),
      .i_normal_index   (s3_index_r[10:8]),
      .i_normal_page    (normal_page3),
      .o_page_free_valid(o_page_free_valid),
      .o_page_free      (o_page_free),
      .o_busy           (o_busy)
  );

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

  // WINDOW TABLES AND GAINS
  logic [CPW_GAIN_W-1:0] gain_cur;
  logic [CPW_GAIN_W-1:0] gain_sfx;
  logic [CPW_GAIN_W-1:0] gain_ramp;

  tba_cpw_bank #(
      .GAIN_DELAY(ST_WIN - ST_GAIN)
  ) u_bank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tbl_wr   (i_tbl_wr),
      .i_valid    (s2_valid_r),
      .i_stream   (s2_stream_r),
      .i_synced   (s2_synced_r),
      .i_sof      (s2_sof_r),
      .i_first    (active2 && (s2_j_r == '0)),
      .i_whole    (whole_r),
      .i_rise_tap (s3_rise_idx_r),
      .i_fall_tap (s3_fall_idx_r),
      .i_ramp_tap (s3_ramp_idx_r),
      .i_window   (flags_r[ST_GAIN].window),
      .i_overlap  (flags_r[ST_GAIN].overlap),
      .i_ramp     (flags_r[ST_GAIN].ramp),
      .o_gain_cur (gain_cur),
      .o_gain_sfx (gain_sfx),
      .o_gain_ramp(gain_ramp)
  );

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
      .i_gain_cur (gain_cur),
      .i_gain_sfx (gain_sfx),
      .i_gain_ramp(gain_ramp),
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

  // EVENTS
  evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r          <= '0;
      evt_r.late_sym <= late_taken;
    end
  end

  assign o_evt = evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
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

  // Windows whose gains stay within one cannot exceed full scale
  a_window_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_r[ST_WIN] && (32'(gain_cur) + 32'(gain_sfx) <= 32'h8000)
     && (32'(gain_ramp) <= 32'h8000)) |-> ##7 !window_sat)
  else $error("tba_cpw: window saturated with gains within one");
`endif

endmodule
