// Section walk of a frame: item boundaries, section header checks and whole PRBs cut from the last beats.
module tba_fh_parse_walk
  import tba_pkg::*;
  import tba_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // beats of the frame
    input logic                 i_take,     // a beat of a frame is taken
    input logic [FH_DATA_W-1:0] i_data,
    input logic [          3:0] i_lanes,    // frame bytes in the beat, 1 to 8
    input logic                 i_frame,    // the walk's frame is still arriving
    input logic                 i_start,    // third beat taken: sections begin in the fourth
    input logic                 i_tagged,
    input logic [         15:0] i_payload,
    input logic                 i_stop,

    // settings of the frame
    input logic       i_comp_hdr,
    input logic [3:0] i_comp_width,
    input logic [3:0] i_comp_meth,

    // verdict
    input logic            i_on_time,  // answered with VERDICT_ON_TIME
    input logic [RB_W-1:0] i_n_rb,

    // PRBs toward the output register
    input  logic                        i_flush,
    input  logic                        i_out_full,
    input  logic                        i_end_pend,
    output logic                        o_hold,
    output logic                        o_prb_valid,
    output logic [            RB_W-1:0] o_prb_rb,
    output logic                        o_prb_bfp,
    output logic [                 3:0] o_prb_exponent,
    output logic [8*PRB_DATA_BYTES-1:0] o_prb_data,
    input  logic                        i_prb_take,

    // result of the walk
    output logic o_done,         // the payload ended after a whole section
    output logic o_fail,         // step 13 failed
    output logic o_fail_format,  // with o_fail: FH_FORMAT, else FH_CORRUPT
    output logic o_busy          // a section header check is in flight
);

  localparam int unsigned SR_BYTES = 56;  // seven beats, the longest PRB and its first beat's lead
  localparam int unsigned POS_W = 6;
  localparam int unsigned LEFT_W = FRAME_LEN_W;
  localparam int unsigned HB_BYTES = SECTION_HDR_BYTES + COMP_HDR_BYTES;
  localparam int unsigned BFP_DATA_BYTES = PRB_BYTES_BFP - 1;
  localparam logic [7:0] COMP_BFP = {UD_WIDTH_BFP, UD_METH_BFP};
  localparam logic [7:0] COMP_16 = {UD_WIDTH_16, UD_METH_NONE};
  // Positions count from lane 0 of the next beat, so an item of L bytes that
  // starts at lane s of this beat ends at s + L - 9.
  localparam logic [POS_W-1:0] POS_LEAD_BFP = POS_W'(PRB_BYTES_BFP - 9);
  localparam logic [POS_W-1:0] POS_LEAD_16 = POS_W'(PRB_BYTES_16 - 9);
  localparam logic [POS_W-1:0] POS_FIX_16 = POS_W'(PRB_BYTES_16 - PRB_BYTES_BFP);

  typedef enum logic [1:0] {
    ITEM_GAP = 2'd0,  // Ethernet and eCPRI headers before the first section
    ITEM_HDR = 2'd1,
    ITEM_PRB = 2'd2
  } item_e;

  // LAST BEATS
  logic [SR_BYTES-1:0][7:0] sr_r;

  always_ff @(posedge i_clk) begin
    if (i_take) sr_r <= {i_data, sr_r[SR_BYTES-1:8]};
  end

  // WALK STATE
  logic               walk_on_r;
  item_e              item_r;
  logic  [ POS_W-1:0] pos_r;  // last byte of the item
  logic               fix_r;  // first PRB of a section, counted as 28 bytes so far
  logic               done_r;
  logic               fail_r;
  logic               fail_format_r;
  logic  [LEFT_W-1:0] left_r;  // payload bytes from the next section on
  logic               left_zero_r;
  logic               left_short_r;
  logic               sec_done_r;  // the section's header passed its checks
  logic               sec_bfp_r;
  logic  [       7:0] prb_left_r;
  logic               last_prb_r;
  logic  [  RB_W-1:0] rb_r;
  logic  [       3:0] hdr_len;
  logic               proc;

  assign hdr_len = i_comp_hdr ? 4'(HB_BYTES) : 4'(SECTION_HDR_BYTES);
  assign proc    = i_take && walk_on_r && !i_stop;

  // SECTION HEADER BYTES
  // The header is kept as its last six bytes, so a 4-byte header sits in
  // bytes 2 to 5. The first byte of a 6-byte header holds only sectionId.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HB_BYTES-1:0][7:0] hb_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        15:0][7:0] win;
  logic [         7:0]      comp_byte;
  logic                     hdr_bfp;
  logic                     hdr_fmt_ok;

  assign win = {i_data, sr_r[SR_BYTES-1:SR_BYTES-8]};

  always_comb begin
    comp_byte  = i_comp_hdr ? hb_r[4] : {i_comp_width, i_comp_meth};
    hdr_bfp    = (comp_byte == COMP_BFP);
    hdr_fmt_ok = hdr_bfp || (comp_byte == COMP_16);
  end

  // ITEM BOUNDARIES IN THE BEAT
  logic [3:0] end_lane;
  logic       end_here;
  logic       complete;
  logic       sec_end;
  logic       new_hdr;
  logic       hdr_same;
  logic       hdr_done;
  logic       prb_done;
  logic [3:0] hdr_end;
  logic [4:0] hdr_reach;
  logic [3:0] exponent;
  logic       exp_bad;

  always_comb begin
    end_lane  = {1'b0, pos_r[2:0]} + 4'd1;
    end_here  = (pos_r[POS_W-1:3] == '0);
    complete  = proc && end_here && (end_lane <= i_lanes);
    sec_end   = complete && ((item_r == ITEM_GAP) || ((item_r == ITEM_PRB) && last_prb_r));
    new_hdr   = sec_end && !left_zero_r && !left_short_r;
    hdr_reach = {1'b0, end_lane} + {1'b0, hdr_len};
    hdr_same  = new_hdr && (hdr_reach <= 5'd8);
    hdr_done  = (complete && (item_r == ITEM_HDR)) || hdr_same;
    hdr_end   = (item_r == ITEM_HDR) ? end_lane : hdr_reach[3:0];
    prb_done  = complete && (item_r == ITEM_PRB);
    // udCompParam of a BFP PRB ending in this beat, 27 bytes before its last
    exponent  = sr_r[POS_W'(29)+POS_W'(pos_r[2:0])][3:0];
    exp_bad   = sec_bfp_r && (exponent > 4'(BFP_EXP_MAX));
  end

  logic [HB_BYTES-1:0][7:0] hb_nxt;

  always_comb begin
    for (int k = 0; k < HB_BYTES; k++) hb_nxt[k] = win[4'(k)+4'd2+hdr_end];
  end

  always_ff @(posedge i_clk) begin
    if (hdr_done) hb_r <= hb_nxt;
  end

  // SECTION CHECK, STAGE 1: everything the RB count does not decide
  // A section of numPrbu 0 fits when the bytes left plus startPrbu PRBs cover
  // the RB count's PRBs, so its length needs no subtraction after the verdict.
  localparam int unsigned SUM_W = LEFT_W + 4;

  logic              chk0_r;
  logic              pre_r;
  logic              chk_go;
  logic [       3:0] sec_b1;
  logic [       7:0] sec_b2;
  logic [       7:0] sec_b3;
  logic [PRBU_W-1:0] start_prbu;
  logic [       7:0] num_prbu;
  logic [LEFT_W-1:0] after_hdr;
  logic [LEFT_W-1:0] num_bytes;
  logic [ SUM_W-1:0] start_bytes;
  logic              pre_fixed_bad_r;
  logic              pre_short_r;
  logic              pre_bfp_r;
  logic [PRBU_W-1:0] pre_start_r;
  logic [       7:0] pre_num_r;
  logic              pre_num_zero_r;
  logic [  PRBU_W:0] pre_end_r;  // startPrbu + numPrbu
  logic [  LEFT_W:0] pre_num_left_r;  // bytes left after a section of numPrbu PRBs
  logic [ SUM_W-1:0] pre_start_left_r;  // bytes left plus startPrbu PRBs

  always_comb begin
    sec_b1 = i_comp_hdr ? hb_r[1][3:0] : hb_r[3][3:0];  // below sectionId
    sec_b2 = i_comp_hdr ? hb_r[2] : hb_r[4];
    sec_b3 = i_comp_hdr ? hb_r[3] : hb_r[5];
    start_prbu = {sec_b1[1:0], sec_b2};
    num_prbu = sec_b3;
    after_hdr = left_r - LEFT_W'(hdr_len);
    num_bytes   = hdr_bfp ? ((LEFT_W'(num_prbu) << 5) - (LEFT_W'(num_prbu) << 2)) :
                            ((LEFT_W'(num_prbu) << 5) + (LEFT_W'(num_prbu) << 4));
    start_bytes = hdr_bfp ? ((SUM_W'(start_prbu) << 5) - (SUM_W'(start_prbu) << 2)) :
                            ((SUM_W'(start_prbu) << 5) + (SUM_W'(start_prbu) << 4));
  end

  always_ff @(posedge i_clk) begin
    if (chk0_r) begin
      // rb [3] and symInc [2] of the second byte must be clear
      pre_fixed_bad_r  <= sec_b1[3] || sec_b1[2] || !hdr_fmt_ok;
      pre_short_r      <= (left_r < LEFT_W'(hdr_len));
      pre_bfp_r        <= hdr_bfp;
      pre_start_r      <= start_prbu;
      pre_num_r        <= num_prbu;
      pre_num_zero_r   <= (num_prbu == '0);
      pre_end_r        <= {1'b0, start_prbu} + (PRBU_W + 1)'(num_prbu);
      pre_num_left_r   <= {1'b0, after_hdr} - {1'b0, num_bytes};
      pre_start_left_r <= SUM_W'(after_hdr) + start_bytes;
    end
  end

  // SECTION CHECK, STAGE 2: the RB count of the verdict, in the verdict's own cycle
  logic [  RB_W+5:0] n_rb_bytes;
  logic [   SUM_W:0] zero_left;
  logic              start_ok;
  logic              range_ok;
  logic              field_bad;
  logic              sec_fits;
  logic              sec_fail;
  logic              sec_fail_format;
  logic [LEFT_W-1:0] next_left;
  logic [       7:0] count;

  assign chk_go = pre_r && i_on_time && walk_on_r;

  always_comb begin
    n_rb_bytes      = pre_bfp_r ? (((RB_W + 6)'(i_n_rb) << 5) - ((RB_W + 6)'(i_n_rb) << 2)) :
                                  (((RB_W + 6)'(i_n_rb) << 5) + ((RB_W + 6)'(i_n_rb) << 4));
    zero_left = {1'b0, pre_start_left_r} - (SUM_W + 1)'(n_rb_bytes);
    start_ok = (pre_start_r < PRBU_W'(i_n_rb));
    range_ok = pre_num_zero_r || (pre_end_r <= (PRBU_W + 1)'(i_n_rb));
    field_bad = pre_fixed_bad_r || !start_ok || !range_ok;
    sec_fits = pre_num_zero_r ? !zero_left[SUM_W] : !pre_num_left_r[LEFT_W];
    next_left = pre_num_zero_r ? zero_left[LEFT_W-1:0] : pre_num_left_r[LEFT_W-1:0];
    count = pre_num_zero_r ? (8'(i_n_rb) - pre_start_r[7:0]) : pre_num_r;
    sec_fail = pre_short_r || field_bad || !sec_fits;
    sec_fail_format = !pre_short_r && field_bad;
  end

  // TRACKER AND RESULT
  logic              stop_all;
  logic              walk_on_nxt;
  item_e             item_nxt;
  logic  [POS_W-1:0] pos_base;
  logic  [POS_W-1:0] pos_nxt;
  logic              fix_nxt;
  logic              done_nxt;
  logic              fail_nxt;
  logic              fail_format_nxt;
  logic              chk0_nxt;
  logic              pre_nxt;
  logic              sec_done_nxt;
  logic              emit;

  assign stop_all = i_stop || i_flush;

  always_comb begin
    walk_on_nxt     = walk_on_r;
    item_nxt        = item_r;
    fix_nxt         = 1'b0;
    done_nxt        = done_r;
    fail_nxt        = fail_r;
    fail_format_nxt = fail_format_r;
    chk0_nxt        = 1'b0;
    pre_nxt         = chk0_r || (pre_r && !chk_go);
    sec_done_nxt    = sec_done_r;
    emit            = 1'b0;

    // a 16-bit section's first PRB is 20 bytes longer than assumed
    pos_base        = (fix_r && !hdr_bfp) ? pos_r + POS_FIX_16 : pos_r;
    pos_nxt         = (proc && !end_here) ? pos_base - POS_W'(8) : pos_base;

    if (chk_go) begin
      if (sec_fail) begin
        fail_nxt        = 1'b1;
        fail_format_nxt = sec_fail_format;
        walk_on_nxt     = 1'b0;
      end else begin
        sec_done_nxt = 1'b1;
      end
    end

    if (prb_done && exp_bad) begin
      fail_nxt        = 1'b1;
      fail_format_nxt = 1'b1;
      walk_on_nxt     = 1'b0;
    end else if (complete) begin
      emit = prb_done;
      if (hdr_done) begin
        item_nxt     = ITEM_PRB;
        pos_nxt      = {2'b00, hdr_end} + POS_LEAD_BFP;
        fix_nxt      = 1'b1;
        chk0_nxt     = 1'b1;
        sec_done_nxt = 1'b0;
      end else if (prb_done && !last_prb_r) begin
        pos_nxt = {2'b00, end_lane} + (sec_bfp_r ? POS_LEAD_BFP : POS_LEAD_16);
      end else if (sec_end && left_zero_r) begin
        done_nxt    = 1'b1;
        walk_on_nxt = 1'b0;
      end else if (sec_end && left_short_r) begin
        fail_nxt        = 1'b1;
        fail_format_nxt = 1'b0;
        walk_on_nxt     = 1'b0;
      end else if (new_hdr) begin
        item_nxt = ITEM_HDR;
        pos_nxt  = POS_W'(hdr_reach) - POS_W'(9);
      end
    end

    if (stop_all) begin
      walk_on_nxt = 1'b0;
      chk0_nxt    = 1'b0;
      pre_nxt     = 1'b0;
      fix_nxt     = 1'b0;
      emit        = 1'b0;
    end

    if (i_start && !stop_all) begin
      walk_on_nxt     = 1'b1;
      item_nxt        = ITEM_GAP;
      pos_nxt         = i_tagged ? POS_W'(5) : POS_W'(1);
      done_nxt        = 1'b0;
      fail_nxt        = 1'b0;
      fail_format_nxt = 1'b0;
      chk0_nxt        = 1'b0;
      pre_nxt         = 1'b0;
      sec_done_nxt    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_on_r     <= 1'b0;
      item_r        <= ITEM_GAP;
      pos_r         <= '0;
      fix_r         <= 1'b0;
      done_r        <= 1'b0;
      fail_r        <= 1'b0;
      fail_format_r <= 1'b0;
      chk0_r        <= 1'b0;
      pre_r         <= 1'b0;
      sec_done_r    <= 1'b0;
    end else begin
      walk_on_r     <= walk_on_nxt;
      item_r        <= item_nxt;
      pos_r         <= pos_nxt;
      fix_r         <= fix_nxt;
      done_r        <= done_nxt;
      fail_r        <= fail_nxt;
      fail_format_r <= fail_format_nxt;
      chk0_r        <= chk0_nxt;
      pre_r         <= pre_nxt;
      sec_done_r    <= sec_done_nxt;
    end
  end

  // SECTION COUNTERS
  logic [LEFT_W-1:0] payload_sections;

  assign payload_sections = LEFT_W'(i_payload) - LEFT_W'(IQ_HDR_BYTES + APP_HDR_BYTES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r       <= '0;
      left_zero_r  <= 1'b0;
      left_short_r <= 1'b0;
      sec_bfp_r    <= 1'b0;
      prb_left_r   <= '0;
      last_prb_r   <= 1'b0;
      rb_r         <= '0;
    end else begin
      if (i_start) begin
        left_r <= payload_sections;
        left_zero_r <= (i_payload == 16'(IQ_HDR_BYTES + APP_HDR_BYTES));
        left_short_r <= (i_payload != 16'(IQ_HDR_BYTES + APP_HDR_BYTES)) &&
                        (i_payload < 16'(IQ_HDR_BYTES + APP_HDR_BYTES) + 16'(hdr_len));
        last_prb_r <= 1'b0;
      end else if (chk_go && !sec_fail) begin
        left_r <= next_left;
        left_zero_r <= (next_left == '0);
        left_short_r <= (next_left != '0) && (next_left < LEFT_W'(hdr_len));
        prb_left_r <= count;
        last_prb_r <= (count == 8'd1);
        rb_r <= pre_start_r[RB_W-1:0];
      end else if (emit) begin
        prb_left_r <= prb_left_r - 8'd1;
        last_prb_r <= (prb_left_r == 8'd2);
        rb_r       <= rb_r + 1'b1;
      end
      if (fix_r) sec_bfp_r <= hdr_bfp;
    end
  end

  // PRB EMISSION
  // A PRB leaves the cycle after its last beat, cut from the shifted beats:
  // a 16-bit PRB that ended at lane p starts at byte p + 1, and a BFP PRB's
  // mantissas at byte p + 22.
  logic            emit_pend_r;
  logic [     2:0] emit_lane_r;  // last lane of the PRB
  logic            emit_bfp_r;
  logic [RB_W-1:0] emit_rb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_pend_r <= 1'b0;
    end else if (i_flush) begin
      emit_pend_r <= 1'b0;
    end else if (emit) begin
      emit_pend_r <= 1'b1;
    end else if (i_prb_take) begin
      emit_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      emit_lane_r <= pos_r[2:0];
      emit_bfp_r  <= sec_bfp_r;
      emit_rb_r   <= rb_r;
    end
  end

  always_comb begin
    o_prb_data = '0;
    for (int k = 0; k < PRB_DATA_BYTES; k++) begin
      if (!emit_bfp_r) begin
        o_prb_data[8*k+:8] = sr_r[POS_W'(k+1)+POS_W'(emit_lane_r)];
      end else if (k < BFP_DATA_BYTES) begin
        o_prb_data[8*k+:8] = sr_r[POS_W'(k+22)+POS_W'(emit_lane_r)];
      end
    end
    o_prb_exponent = emit_bfp_r ? sr_r[POS_W'(21)+POS_W'(emit_lane_r)][3:0] : 4'd0;
  end

  assign o_prb_valid = emit_pend_r;
  assign o_prb_rb = emit_rb_r;
  assign o_prb_bfp = emit_bfp_r;

  // A beat may shift the buffer only once the pending PRB is sure to leave,
  // and a PRB may end only once its section passed and no END waits.
  assign o_hold = (emit_pend_r && i_out_full) ||
                  (i_frame && walk_on_r && (item_r == ITEM_PRB) && end_here && (!sec_done_r || i_end_pend));

  assign o_done = done_r;
  assign o_fail = fail_r;
  assign o_fail_format = fail_format_r;
  assign o_busy = chk0_r || pre_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_prb_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prb_done |-> sec_done_r && !fix_r)
  else $error("tba_fh_parse_walk: PRB ended before its section was checked");

  a_emit_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> i_on_time)
  else $error("tba_fh_parse_walk: PRB of a frame not on time");

  a_emit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> !emit_pend_r || i_prb_take)
  else $error("tba_fh_parse_walk: PRB ended while the previous one still waits");

  a_shift_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   (emit_pend_r && i_take) |-> i_prb_take)
  else $error("tba_fh_parse_walk: beat shifted under a PRB not yet sent");

  a_one_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_done |-> !chk0_r && !pre_r)
  else $error("tba_fh_parse_walk: section header while the last one is still checked");

  a_fix_not_ending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix_r |-> !end_here)
  else $error("tba_fh_parse_walk: first PRB of a section ends before its length is known");

  a_prb_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> (prb_left_r != '0))
  else $error("tba_fh_parse_walk: PRB beyond the section's count");

  a_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_r && fail_r))
  else $error("tba_fh_parse_walk: walk both done and failed");
`endif

endmodule
