// Tag verdict of each frame header against its stream's slot and reference symbol.
module tba_fh_sym_verdict
  import tba_pkg::*;
  import tba_fh_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_flush,
    // only the frame structure fields of the bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                i_hold,           // a frame is open
    input  logic                                                i_hdr_valid,
    input  fh_hdr_t                                             i_hdr,
    output logic                                                o_hdr_res_valid,
    output fh_hdr_res_t                                         o_hdr_res,
    output logic         [STREAM_W-1:0]                         o_stream,         // with o_hdr_res_valid
    output logic         [   SEQ_W-1:0]                         o_seq,
    input  logic         [   N_CAR-1:0][N_SEQ-1:0]              i_open,
    input  logic         [   N_CAR-1:0][N_SEQ-1:0]              i_sealed,
    input  fh_tag_t      [   N_CAR-1:0][N_SEQ-1:0]              i_tag,
    input  logic         [   N_CAR-1:0][N_SEQ-1:0][   RB_W-1:0] i_n_rb,
    input  logic         [   N_CAR-1:0]                         i_newest_valid,
    input  fh_tag_t      [   N_CAR-1:0]                         i_newest_tag,
    input  logic         [N_STREAM-1:0]                         i_bound,
    input  logic         [N_STREAM-1:0][SEQ_W-1:0]              i_seq,
    input  logic         [N_STREAM-1:0]                         i_cand_valid,
    input  logic         [N_STREAM-1:0][SEQ_W-1:0]              i_cand_seq,
    input  logic         [N_STREAM-1:0][N_SEQ-1:0]              i_fin,
    input  logic         [N_STREAM-1:0]                         i_unbind          // the slot leaves its symbol now
);

  localparam int unsigned TS_W = 15;
  localparam int unsigned SF_PAD = 16;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    fh_tag_t             tag;
    logic                open_tag;  // the tag of an open symbol of the carrier
    logic                format;
    logic                car_en;
    logic [1:0]          sf_type;
    logic [TS_W-1:0]     dw;
    logic [TS_W-1:0]     ts;
    logic                ref_valid;
    fh_tag_t             ref_tag;
    logic [SEQ_W-1:0]    ref_seq;
    logic                ref_bound;
    logic                ref_done;  // sealed, done, in error or closed
    logic [RB_W-1:0]     ref_n_rb;
  } check_t;

  // Start of symbol k in a subframe, in Ts, as the timer places it: the first
  // symbol of each normal-CP slot carries the long CP.
  function automatic logic [TS_W-1:0] sym_start(logic cp_ext, logic [SYMBOL_ID_W-1:0] symbol);
    logic [TS_W-1:0] ts;
    ts = TS_W'(MAX_SYM_TS) * TS_W'(symbol);
    if (!cp_ext) begin
      ts = TS_W'(CP_NORM + NFFT) * TS_W'(symbol);
      if (symbol >= SYMBOL_ID_W'(1)) ts = ts + TS_W'(CP_NORM_FIRST - CP_NORM);
      if (symbol >= SYMBOL_ID_W'(SYM_PER_SF_NORM / 2 + 1)) ts = ts + TS_W'(CP_NORM_FIRST - CP_NORM);
    end
    return ts;
  endfunction

  // a is ahead of b, frameId taken modulo 256
  function automatic logic tag_ahead(fh_tag_t a, fh_tag_t b);
    logic [FRAME_ID_W-1:0] diff;
    diff = a.frame_id - b.frame_id;
    if (diff == '0) return {a.subframe, a.symbol} > {b.subframe, b.symbol};
    return !diff[FRAME_ID_W-1];
  endfunction

  // QUERY CAPTURE
  logic    query_r;
  logic    taken_r;
  fh_hdr_t hdr_r;
  logic    capture;
  logic    check_valid_r;
  check_t  check_r;
  logic    res_valid_r;

  assign capture = i_hdr_valid && !taken_r && !i_hold && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_r <= 1'b0;
      taken_r <= 1'b0;
    end else if (i_flush) begin
      query_r <= 1'b0;
      taken_r <= 1'b0;
    end else begin
      query_r <= capture;
      if (capture) begin
        taken_r <= 1'b1;
      end else if (res_valid_r) begin
        taken_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      hdr_r <= i_hdr;
    end
  end

  // STAGE 1: FRAME BANK AND REFERENCE SYMBOL
  check_t check_nxt;

  always_comb begin
    logic                  car;
    logic [SF_PAD-1:0][1:0] pattern;
    logic [SF_PAD-1:0]     cp_mask;
    logic [SEQ_W-1:0]      seq;

    car                     = hdr_r.stream[0];
    pattern                 = '0;
    pattern[N_SUBFRAME-1:0] = i_cfg.tdd_pattern;
    cp_mask                 = SF_PAD'(i_cfg.cp_ext_mask[car]);

    // The bank changes LOOKAHEAD before a frame starts, inside the window of
    // the last symbols of the frame before, so the tag of an open symbol is
    // judged as that symbol and never by the bank in force.
    check_nxt.open_tag = 1'b0;
    for (int k = 0; k < N_SEQ; k++) begin
      if (i_open[car][k] && (i_tag[car][k] == hdr_r.tag)) check_nxt.open_tag = 1'b1;
    end

    check_nxt.stream  = hdr_r.stream;
    check_nxt.tag     = hdr_r.tag;
    check_nxt.format  = !check_nxt.open_tag && ((hdr_r.tag.subframe >= 4'(N_SUBFRAME))
        || (hdr_r.tag.symbol >= SYMBOL_ID_W'(SYM_PER_SF_NORM))
        || (cp_mask[hdr_r.tag.subframe] && (hdr_r.tag.symbol >= SYMBOL_ID_W'(SYM_PER_SF_EXT))));
    check_nxt.car_en  = i_cfg.car_en[car];
    check_nxt.sf_type = pattern[hdr_r.tag.subframe];
    check_nxt.dw      = cp_mask[hdr_r.tag.subframe] ? i_cfg.dwpts_ext : i_cfg.dwpts_norm;
    check_nxt.ts      = sym_start(cp_mask[hdr_r.tag.subframe], hdr_r.tag.symbol);

    // the bound symbol, else the oldest one still to be done, else the newest
    seq = i_bound[hdr_r.stream] ? i_seq[hdr_r.stream] : i_cand_seq[hdr_r.stream];
    check_nxt.ref_seq   = seq;
    check_nxt.ref_bound = i_bound[hdr_r.stream];
    check_nxt.ref_n_rb  = i_n_rb[car][seq];
    if (i_bound[hdr_r.stream] || i_cand_valid[hdr_r.stream]) begin
      check_nxt.ref_valid = 1'b1;
      check_nxt.ref_tag   = i_tag[car][seq];
      check_nxt.ref_done  = i_sealed[car][seq] || i_fin[hdr_r.stream][seq];
    end else begin
      check_nxt.ref_valid = i_newest_valid[car];
      check_nxt.ref_tag   = i_newest_tag[car];
      check_nxt.ref_done  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= query_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (query_r) begin
      check_r <= check_nxt;
    end
  end

  // STAGE 2: COMPARES AND VERDICT
  // The slot is looked at again here, so that a seal or a free since stage 1,
  // or one in this cycle, turns an on-time verdict late.
  fh_verdict_e verdict;
  logic        car_r;
  logic        still_bound;
  logic        not_tx;

  assign car_r = check_r.stream[0];
  assign still_bound = i_bound[check_r.stream] && (i_seq[check_r.stream] == check_r.ref_seq)
      && !i_sealed[car_r][check_r.ref_seq] && !i_fin[check_r.stream][check_r.ref_seq]
      && !i_unbind[check_r.stream];
  assign not_tx = !check_r.open_tag && (!check_r.car_en || !((check_r.sf_type == SF_DL)
      || ((check_r.sf_type == SF_SPECIAL) && (check_r.ts < check_r.dw))));

  always_comb begin
    if (check_r.format) begin
      verdict = VERDICT_FORMAT;
    end else if (not_tx) begin
      verdict = VERDICT_NOT_TX;
    end else if (!check_r.ref_valid || tag_ahead(check_r.tag, check_r.ref_tag)) begin
      verdict = VERDICT_EARLY;
    end else if (check_r.tag != check_r.ref_tag) begin
      verdict = VERDICT_LATE;
    end else if (check_r.ref_done) begin
      verdict = VERDICT_LATE;
    end else if (!check_r.ref_bound) begin
      verdict = VERDICT_EARLY;
    end else if (still_bound) begin
      verdict = VERDICT_ON_TIME;
    end else begin
      verdict = VERDICT_LATE;
    end
  end

  fh_hdr_res_t               res_r;
  logic        [STREAM_W-1:0] stream_r;
  logic        [   SEQ_W-1:0] seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= check_valid_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      res_r.verdict <= verdict;
      res_r.n_rb    <= (verdict == VERDICT_ON_TIME) ? check_r.ref_n_rb : '0;
      stream_r      <= check_r.stream;
      seq_r         <= check_r.ref_seq;
    end
  end

  assign o_hdr_res_valid = res_valid_r;
  assign o_hdr_res       = res_r;
  assign o_stream        = stream_r;
  assign o_seq           = seq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_hdr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_hdr_valid && !o_hdr_res_valid && !i_flush) |=> i_flush || (i_hdr_valid && $stable(
      i_hdr
  )))
  else $error("tba_fh_sym_verdict: header query changed before its answer");

  a_res_for_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_res_valid |-> i_hdr_valid)
  else $error("tba_fh_sym_verdict: answer with no query on the port");

  a_res_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_res_valid |=> !o_hdr_res_valid)
  else $error("tba_fh_sym_verdict: answer longer than one cycle");

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   $onehot0({query_r, check_valid_r, res_valid_r}))
  else $error("tba_fh_sym_verdict: two queries in the pipeline");
`endif
`endif

endmodule
