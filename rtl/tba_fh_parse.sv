// Fronthaul frame parser: header checks, the tag query, PRB items and one outcome per frame.
module tba_fh_parse
  import tba_pkg::*;
  import tba_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // stream FIFO
    input  logic     i_valid,
    input  fh_beat_t i_beat,
    output logic     o_ready,

    input fh_cfg_t                i_fh_cfg,
    input logic    [N_STREAM-1:0] i_eaxc_wr,  // pulse: the stream's eAxC entry was written
    input logic                   i_flush,

    // tag query to tba_fh_sym
    output logic        o_hdr_valid,
    output fh_hdr_t     o_hdr,
    input  logic        i_hdr_res_valid,
    input  fh_hdr_res_t i_hdr_res,

    // PRB and END items to tba_fh_prb
    output logic    o_prb_valid,
    output fh_prb_t o_prb,
    input  logic    i_prb_ready,

    output fh_evt_t o_evt,
    output logic    o_busy
);

  localparam int unsigned BEATS_W = 11;
  localparam int unsigned LEN_W = BEATS_W + 3;

  typedef enum logic [2:0] {
    FIN_LAST     = 3'd0,  // the frame's last beat
    FIN_RESET    = 3'd1,  // reset cut mark, or a start of frame while the frame was open
    FIN_OVERFLOW = 3'd2,  // overflow cut mark
    FIN_ORPHAN   = 3'd3,  // overflow cut mark with no frame open
    FIN_SHORT    = 3'd4   // a one-beat frame that also cut the frame before it
  } fin_kind_e;

  // INTAKE
  logic       hold;
  logic       take;
  logic       t_cut;
  logic       t_sof;
  logic       t_beat;
  logic       t_last;
  logic       end_open;
  logic       in_frame_r;
  logic [3:0] lanes;
  logic       keep_bad;

  // The take leaves out the reset gate of the ready output, to keep it off
  // the reset's fanout. A take in a reset cycle loads only data registers.
  assign o_ready  = i_rst_n && !hold;
  assign take     = i_valid && !hold;
  assign t_cut    = take && i_beat.cut;
  assign t_sof    = take && !i_beat.cut && i_beat.sof;
  assign t_beat   = take && !i_beat.cut && (i_beat.sof || in_frame_r);
  assign t_last   = t_beat && i_beat.last;
  assign end_open = in_frame_r && (t_cut || t_sof);

  // Frame bytes of the beat: every beat but the last is full, and the last
  // holds a run of TKEEP ones from bit 0.
  always_comb begin
    keep_bad = 1'b0;
    case (i_beat.keep)
      8'h01: lanes = 4'd1;
      8'h03: lanes = 4'd2;
      8'h07: lanes = 4'd3;
      8'h0F: lanes = 4'd4;
      8'h1F: lanes = 4'd5;
      8'h3F: lanes = 4'd6;
      8'h7F: lanes = 4'd7;
      8'hFF: lanes = 4'd8;
      default: begin
        lanes    = 4'd8;
        keep_bad = 1'b1;
      end
    endcase
    if (!i_beat.last && (i_beat.keep != 8'hFF)) keep_bad = 1'b1;
  end

  // FRAME STATE
  logic                  dis_r;  // disabled at the first beat or since
  logic                  flushed_r;
  logic    [BEATS_W-1:0] beats_r;  // beats of the frame taken so far
  logic                  keep_bad_r;
  fh_cfg_t               cfg_r;
  fh_cfg_t               frame_cfg;
  logic    [BEATS_W-1:0] index;
  logic                  head;
  logic                  active;

  assign frame_cfg = t_sof ? i_fh_cfg : cfg_r;
  assign index     = t_sof ? '0 : beats_r;
  assign head      = (index < BEATS_W'(4));
  assign active    = i_fh_cfg.enable && !i_flush && (t_sof || (!dis_r && !flushed_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      dis_r      <= 1'b0;
      flushed_r  <= 1'b0;
      beats_r    <= '0;
      keep_bad_r <= 1'b0;
    end else begin
      if (t_sof) begin
        in_frame_r <= !i_beat.last;
        dis_r      <= !i_fh_cfg.enable;
        flushed_r  <= i_flush;
        beats_r    <= BEATS_W'(1);
        keep_bad_r <= keep_bad;
      end else begin
        if (t_beat) begin
          if (beats_r != '1) beats_r <= beats_r + 1'b1;
          if (keep_bad) keep_bad_r <= 1'b1;
          if (i_beat.last) in_frame_r <= 1'b0;
        end
        if (t_cut) in_frame_r <= 1'b0;
        if (in_frame_r && !i_fh_cfg.enable) dis_r <= 1'b1;
        if (in_frame_r && i_flush) flushed_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (t_sof) begin
      cfg_r <= i_fh_cfg;
    end
  end

  // HEADER FIELDS AND CHECKS
  logic                   vlan_tag;
  logic    [        15:0] payload;
  logic    [        16:0] msg_end;
  logic    [STREAM_W-1:0] stream;
  logic    [         7:0] seq_id;
  logic                   filtered;
  logic                   bad_ecpri;
  logic                   bad_payload;
  logic                   bad_iq;
  logic                   unknown;
  logic                   format;
  logic                   query_ok;
  fh_hdr_t                hdr_query;

  tba_fh_parse_hdr u_hdr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_take       (t_beat),
      .i_head       (head),
      .i_index      (index[1:0]),
      .i_data       (i_beat.data),
      .i_cfg        (frame_cfg),
      .o_tagged     (vlan_tag),
      .o_payload    (payload),
      .o_msg_end    (msg_end),
      .o_stream     (stream),
      .o_seq_id     (seq_id),
      .o_filtered   (filtered),
      .o_bad_ecpri  (bad_ecpri),
      .o_bad_payload(bad_payload),
      .o_bad_iq     (bad_iq),
      .o_unknown    (unknown),
      .o_format     (format),
      .o_query_ok   (query_ok),
      .o_hdr        (hdr_query)
  );

  // TAG QUERY
  // The application header ends in the fourth beat. The query goes out if
  // every check known by then passes, even when that beat is the last, since
  // the verdict comes ahead of the length rules in the step order.
  logic                   beat3;
  logic                   q_go;
  logic                   q_wait_r;
  logic                   q_held_r;  // the query is past its first cycle
  logic                   q_ans_r;
  fh_hdr_t                hdr_r;
  fh_verdict_e            verdict_r;
  logic        [RB_W-1:0] n_rb_r;
  logic                   res_take;
  logic                   on_time_r;

  assign beat3 = t_beat && !t_sof && (beats_r == BEATS_W'(3));
  assign q_go     = beat3 && active && query_ok && !keep_bad_r && !keep_bad &&
                    (!i_beat.last || (lanes >= (vlan_tag ? 4'd6 : 4'd2)));
  // A verdict counts only for a query raised at least one cycle before.
  assign res_take = i_hdr_res_valid && q_wait_r && q_held_r;

  // FRAME END
  logic                  fin_pend_r;
  fin_kind_e             fin_kind_r;
  logic                  fin_again_r;  // a one-beat frame ends after this one
  logic                  fin_again_off_r;
  logic      [LEN_W-1:0] fin_len_r;
  logic                  fin_user_r;
  logic                  fin_keep_r;
  logic                  fin_off_r;  // step 3 at the frame's last beat
  logic                  fin_ready;
  logic                  fin_go;
  logic                  end_pend_r;
  logic                  walk_busy;

  assign fin_ready = !q_wait_r && !walk_busy && !(q_ans_r && end_pend_r);
  assign fin_go    = fin_pend_r && (fin_ready || i_flush);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wait_r  <= 1'b0;
      q_held_r  <= 1'b0;
      q_ans_r   <= 1'b0;
      on_time_r <= 1'b0;
    end else if (i_flush) begin
      q_wait_r  <= 1'b0;
      q_held_r  <= 1'b0;
      q_ans_r   <= 1'b0;
      on_time_r <= 1'b0;
    end else begin
      q_held_r <= q_wait_r && !res_take;
      if (q_go) begin
        q_wait_r <= 1'b1;
      end else if (res_take) begin
        q_wait_r <= 1'b0;
      end
      if (res_take) begin
        q_ans_r   <= 1'b1;
        on_time_r <= (i_hdr_res.verdict == VERDICT_ON_TIME);
      end else if (fin_go) begin
        q_ans_r   <= 1'b0;
        on_time_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_go) hdr_r <= hdr_query;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_r <= VERDICT_ON_TIME;
      n_rb_r    <= '0;
    end else if (res_take) begin
      verdict_r <= i_hdr_res.verdict;
      n_rb_r    <= i_hdr_res.n_rb;
    end
  end

  assign o_hdr_valid = q_wait_r && i_rst_n;
  assign o_hdr       = hdr_r;

  // The walk sees the verdict in its own cycle, so a section waiting for it
  // is checked at once and its first PRB can end in the next cycle.
  logic            walk_on_time;
  logic [RB_W-1:0] walk_n_rb;

  assign walk_on_time = res_take ? (i_hdr_res.verdict == VERDICT_ON_TIME) : on_time_r;
  assign walk_n_rb    = res_take ? i_hdr_res.n_rb : n_rb_r;

  // SECTION WALK
  logic                        walk_start;
  logic                        walk_stop;
  logic                        walk_hold;
  logic                        walk_done;
  logic                        walk_fail;
  logic                        walk_fail_format;
  logic                        emit_valid;
  logic [            RB_W-1:0] emit_rb;
  logic                        emit_bfp;
  logic [                 3:0] emit_exponent;
  logic [8*PRB_DATA_BYTES-1:0] emit_data;
  logic                        emit_take;
  logic                        out_valid_r;

  assign walk_start = t_beat && !t_sof && (beats_r == BEATS_W'(2)) && !i_beat.last && active;
  assign walk_stop  = t_sof || t_cut || (beat3 && !q_go) || (res_take && (i_hdr_res.verdict != VERDICT_ON_TIME)) ||
                      (in_frame_r && (dis_r || flushed_r || !i_fh_cfg.enable));

  tba_fh_parse_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (t_beat),
      .i_data        (i_beat.data),
      .i_lanes       (lanes),
      .i_frame       (in_frame_r),
      .i_start       (walk_start),
      .i_tagged      (vlan_tag),
      .i_payload     (payload),
      .i_stop        (walk_stop),
      .i_comp_hdr    (cfg_r.comp_hdr),
      .i_comp_width  (cfg_r.comp_width),
      .i_comp_meth   (cfg_r.comp_meth),
      .i_on_time     (walk_on_time),
      .i_n_rb        (walk_n_rb),
      .i_flush       (i_flush),
      .i_out_full    (out_valid_r),
      .i_end_pend    (end_pend_r),
      .o_hold        (walk_hold),
      .o_prb_valid   (emit_valid),
      .o_prb_rb      (emit_rb),
      .o_prb_bfp     (emit_bfp),
      .o_prb_exponent(emit_exponent),
      .o_prb_data    (emit_data),
      .i_prb_take    (emit_take),
      .o_done        (walk_done),
      .o_fail        (walk_fail),
      .o_fail_format (walk_fail_format),
      .o_busy        (walk_busy)
  );

  assign hold = walk_hold || (fin_pend_r && !fin_ready) || fin_again_r;

  // FRAME END CAPTURE
  logic [LEN_W-1:0] frame_len;

  assign frame_len = {(t_sof ? '0 : beats_r), 3'b000} + LEN_W'(lanes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_pend_r      <= 1'b0;
      fin_kind_r      <= FIN_LAST;
      fin_again_r     <= 1'b0;
      fin_again_off_r <= 1'b0;
      fin_len_r       <= '0;
      fin_user_r      <= 1'b0;
      fin_keep_r      <= 1'b0;
      fin_off_r       <= 1'b0;
    end else begin
      if (fin_go) fin_pend_r <= 1'b0;
      if (fin_go && fin_again_r) begin
        fin_pend_r  <= !i_flush;
        fin_kind_r  <= FIN_SHORT;
        fin_off_r   <= fin_again_off_r;
        fin_again_r <= 1'b0;
      end
      if (end_open) begin
        fin_pend_r      <= 1'b1;
        fin_kind_r      <= (t_cut && i_beat.user) ? FIN_OVERFLOW : FIN_RESET;
        fin_again_r     <= t_sof && i_beat.last;
        fin_again_off_r <= !active;
      end else if (t_cut && i_beat.user) begin
        fin_pend_r <= 1'b1;
        fin_kind_r <= FIN_ORPHAN;
      end else if (t_last) begin
        fin_pend_r <= 1'b1;
        fin_kind_r <= FIN_LAST;
        fin_len_r  <= frame_len;
        fin_user_r <= i_beat.user;
        fin_keep_r <= keep_bad_r || keep_bad;
        fin_off_r  <= !active;
      end
    end
  end

  // OUTCOME, in the order of the steps
  logic    [5:0] hdr_bytes;  // E + 4
  logic          len_bad;
  logic          corrupt_early;
  logic          all_pass;
  logic          seq_check;
  logic          good;
  logic          end_item;
  fh_evt_t       out_evt;

  always_comb begin
    hdr_bytes = vlan_tag ? 6'(ETH_HDR_BYTES + VLAN_TAG_BYTES + ECPRI_HDR_BYTES) :
                         6'(ETH_HDR_BYTES + ECPRI_HDR_BYTES);
    len_bad   = bad_payload || (fin_len_r > LEN_W'(MAX_FRAME_BYTES)) ||
                !((17'(fin_len_r) == msg_end) ||
                  ((fin_len_r == LEN_W'(MIN_FRAME_BYTES)) && (msg_end <= 17'(MIN_FRAME_BYTES))));
    corrupt_early = fin_user_r || fin_keep_r || (fin_len_r < LEN_W'(hdr_bytes));

    out_evt = '0;
    seq_check = 1'b0;
    all_pass = 1'b0;
    case (fin_kind_r)
      FIN_OVERFLOW, FIN_ORPHAN: out_evt[FH_CNT_OVERFLOW] = 1'b1;
      FIN_RESET:                out_evt[FH_CNT_CORRUPT] = 1'b1;
      FIN_SHORT:                out_evt[FH_CNT_CORRUPT] = !fin_off_r;
      default: begin
        if (fin_off_r) begin
          // step 3, no counter
        end else if (corrupt_early) begin
          out_evt[FH_CNT_CORRUPT] = 1'b1;
        end else if (filtered) begin
          out_evt[FH_CNT_FILTERED] = 1'b1;
        end else if (bad_ecpri) begin
          out_evt[FH_CNT_UNSUPPORTED] = 1'b1;
        end else if (len_bad) begin
          out_evt[FH_CNT_CORRUPT] = 1'b1;
        end else if (bad_iq) begin
          out_evt[FH_CNT_UNSUPPORTED] = 1'b1;
        end else if (unknown) begin
          out_evt[FH_CNT_UNKNOWN] = 1'b1;
        end else if (format) begin
          out_evt[FH_CNT_FORMAT] = 1'b1;
          seq_check = 1'b1;
        end else if (q_ans_r) begin
          seq_check = 1'b1;
          case (verdict_r)
            VERDICT_FORMAT: out_evt[FH_CNT_FORMAT] = 1'b1;
            VERDICT_NOT_TX: out_evt[FH_CNT_NOT_TX] = 1'b1;
            VERDICT_EARLY:  out_evt[FH_CNT_EARLY] = 1'b1;
            VERDICT_LATE:   out_evt[FH_CNT_LATE] = 1'b1;
            default: begin
              if (walk_fail) begin
                out_evt[FH_CNT_FORMAT]  = walk_fail_format;
                out_evt[FH_CNT_CORRUPT] = !walk_fail_format;
              end else if (!walk_done) begin
                out_evt[FH_CNT_CORRUPT] = 1'b1;
              end else begin
                all_pass = 1'b1;
              end
            end
          endcase
        end
      end
    endcase
    good     = all_pass && (verdict_r == VERDICT_ON_TIME);
    end_item = fin_go && q_ans_r && !i_flush;
  end

  // SEQUENCE NUMBERS
  logic [N_STREAM-1:0]      seq_has_r;
  logic [N_STREAM-1:0][7:0] seq_next_r;
  logic                     enable_r;
  logic                     seq_upd;
  logic                     seq_err;

  assign seq_upd = fin_go && (fin_kind_r == FIN_LAST) && seq_check;
  assign seq_err = seq_upd && seq_has_r[stream] && (seq_next_r[stream] != seq_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      seq_has_r <= '0;
    end else begin
      enable_r <= i_fh_cfg.enable;
      for (int s = 0; s < N_STREAM; s++) begin
        if (i_eaxc_wr[s] || (i_fh_cfg.enable && !enable_r)) begin
          seq_has_r[s] <= 1'b0;
        end else if (seq_upd && (stream == STREAM_W'(s))) begin
          seq_has_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_upd) seq_next_r[stream] <= seq_id + 8'd1;
  end

  // EVENTS
  fh_evt_t evt_r;
  fh_evt_t evt_nxt;

  always_comb begin
    evt_nxt                  = fin_go ? out_evt : '0;
    evt_nxt[FH_CNT_RECEIVED] = t_sof;
    evt_nxt[FH_CNT_SEQUENCE] = seq_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= evt_nxt;
    end
  end

  assign o_evt = evt_r;

  // OUTPUT ITEMS
  // A frame's last PRB leaves ahead of its END, and no PRB of the next frame
  // ends while that END waits.
  logic                   end_good_r;
  logic    [STREAM_W-1:0] end_stream_r;
  logic                   out_free;
  fh_prb_t                out_r;

  assign out_free  = !out_valid_r || i_prb_ready;
  assign emit_take = out_free && emit_valid && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      end_pend_r  <= 1'b0;
    end else if (i_flush) begin
      out_valid_r <= 1'b0;
      end_pend_r  <= 1'b0;
    end else begin
      if (out_free) out_valid_r <= emit_valid || end_pend_r;
      if (out_free && !emit_valid) end_pend_r <= 1'b0;
      if (end_item) end_pend_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_item) begin
      end_good_r   <= good;
      end_stream_r <= hdr_r.stream;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_r <= '0;
      if (emit_valid) begin
        out_r.kind     <= PRB_ITEM_PRB;
        out_r.stream   <= hdr_r.stream;
        out_r.rb       <= emit_rb;
        out_r.bfp      <= emit_bfp;
        out_r.exponent <= emit_exponent;
        out_r.data     <= emit_data;
      end else begin
        out_r.kind   <= PRB_ITEM_END;
        out_r.stream <= end_stream_r;
        out_r.good   <= end_good_r;
      end
    end
  end

  assign o_prb_valid = out_valid_r && i_rst_n;
  assign o_prb = out_r;

  assign o_busy = fin_pend_r || q_wait_r || out_valid_r || end_pend_r || emit_valid || walk_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_valid && !o_ready) |=> i_valid && $stable(
      i_beat
  ))
  else $error("tba_fh_parse: FIFO entry changed before it was taken");

  a_prb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_prb_valid && !i_prb_ready && !i_flush) |=> o_prb_valid && $stable(
      o_prb
  ))
  else $error("tba_fh_parse: item changed before its handshake");

  a_hdr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_hdr_valid && !i_hdr_res_valid && !i_flush) |=> o_hdr_valid && $stable(
      o_hdr
  ))
  else $error("tba_fh_parse: query changed before its answer");

  a_res_to_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_res_valid |-> o_hdr_valid)
  else $error("tba_fh_parse: verdict without a query");

  a_res_not_at_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_res_valid |-> $past(o_hdr_valid))
  else $error("tba_fh_parse: verdict in the query's first cycle");

  a_query_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_res_valid |=> !o_hdr_valid)
  else $error("tba_fh_parse: query held after its verdict");

  // Answered queries that still owe their END, and PRBs only before it
  logic [1:0] owed_r;
  logic       end_sent;
  logic       prb_sent;

  assign end_sent = o_prb_valid && i_prb_ready && (o_prb.kind == PRB_ITEM_END);
  assign prb_sent = o_prb_valid && i_prb_ready && (o_prb.kind == PRB_ITEM_PRB);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + 2'(res_take) - 2'(end_sent);
    end
  end

  a_one_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_go |-> !q_wait_r && !q_ans_r && !fin_pend_r)
  else $error("tba_fh_parse: query raised while the last frame is still open");

  a_end_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) end_sent |-> (owed_r != '0))
  else $error("tba_fh_parse: END without an answered query");

  // one frame whose END waits, and the frame being parsed
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= 2'd2)
  else $error("tba_fh_parse: answered queries pile up without their END");

  a_prb_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) prb_sent |-> (owed_r != '0))
  else $error("tba_fh_parse: PRB item outside an answered frame");

  a_end_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   (end_pend_r && emit_valid && out_free) |=> (o_prb.kind == PRB_ITEM_PRB))
  else $error("tba_fh_parse: END ahead of the last PRB of its frame");

  // One outcome counter per frame end, and frames opened against frames ended
  logic [2:0] open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + 3'(t_sof) - 3'(fin_go && (fin_kind_r != FIN_ORPHAN));
    end
  end

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      evt_nxt & ~(fh_evt_t'(1) << FH_CNT_RECEIVED) & ~(fh_evt_t'(1) << FH_CNT_SEQUENCE)
  ))
  else $error("tba_fh_parse: two outcome counters in one cycle");

  a_outcome_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (fin_go && !i_flush && (fin_kind_r != FIN_LAST) && (fin_kind_r != FIN_SHORT)) |->
                   (out_evt != '0))
  else $error("tba_fh_parse: cut frame without its counter");

  a_outcome_or_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (fin_go && !i_flush && (fin_kind_r == FIN_LAST) && !fin_off_r) |->
                   ((out_evt != '0) || good))
  else $error("tba_fh_parse: frame ended with neither a counter nor a good END");

  a_open_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r <= 3'd2)
  else $error("tba_fh_parse: more frames open than the parser holds");

  a_sequence_with_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_err |-> fin_go && seq_check)
  else $error("tba_fh_parse: sequence counted outside a frame's end");

  a_query_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (fin_go && !i_flush && (fin_kind_r == FIN_LAST) && !fin_off_r && !corrupt_early &&
                    !filtered && !bad_ecpri && !len_bad && !bad_iq && !unknown && !format) |-> q_ans_r)
  else $error("tba_fh_parse: frame passed the header checks without a verdict");

  a_walk_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (fin_go && !i_flush && (fin_kind_r == FIN_LAST) && !fin_off_r && !corrupt_early &&
                    !len_bad && q_ans_r && (verdict_r == VERDICT_ON_TIME)) |-> (walk_done || walk_fail))
  else $error("tba_fh_parse: payload walk unfinished at the end of a whole frame");
`endif

endmodule
