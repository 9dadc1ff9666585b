`timescale 1ns / 1ps

module tb_fh_parse;
  import tba_pkg::*;
  import tba_fh_pkg::*;

  localparam int WATCHDOG = 2000000;
  localparam int QUIET_CYC = 24;
  localparam int RX_LAG_MAX = 32;
  localparam int VERDICT_STALL_MAX = 4;  // an 8-beat frame takes at most 8 + 4 cycles
  localparam int STREAM_FIFO_DEPTH = 32;

  // OUTCOME CODES (fh_cnt_e values, NONE when the parser counts nothing)
  localparam int NONE = -1;

  // how a frame leaves the driver
  typedef enum int {
    END_NORMAL,
    END_CUT,       // a cut mark after end_after beats
    END_SOF,       // the next frame's sof after end_after beats
    END_FLUSH,     // i_flush after end_after beats, rest of the frame sent
    END_DISABLED   // enable clear at the first beat or before the last
  } end_kind_e;

  typedef enum int {
    Q_NONE,
    Q_OPTIONAL,
    Q_REQUIRED
  } query_e;

  // single faults of the outcome table, each with its own frame
  typedef enum int {
    F_NONE,
    F_MAC,
    F_VLAN_ID,
    F_VLAN_UNTAGGED,
    F_VLAN_TAGGED,
    F_ETYPE,
    F_ETYPE_TAG2,
    F_REVISION,
    F_CBIT,
    F_MSGTYPE,
    F_RSV_BITS,
    F_P_SMALL,
    F_LEN_LONG,
    F_LEN_SHORT,
    F_PAD60,
    F_PAD_BAD,
    F_PAD_SHORT,
    F_HUGE,
    F_TINY,
    F_EBIT,
    F_SUBSEQ,
    F_EAXC_UNKNOWN,
    F_EAXC_INVALID,
    F_EAXC_LOWEST,
    F_EAXC_MASKED,
    F_DIR,
    F_PVER,
    F_FILT,
    F_SUBFRAME,
    F_SLOT,
    F_SYMBOL,
    F_NOT_TX,
    F_EARLY,
    F_LATE,
    F_VFORMAT,
    F_SEC_RB,
    F_SEC_SYMINC,
    F_SEC_START,
    F_SEC_START_NRB,
    F_SEC_COUNT,
    F_SEC_NUM0,
    F_SEC_WIDTH,
    F_SEC_METH,
    F_SEC_REG,
    F_SEC_EXP,
    F_SEC_16,
    F_SEC_PAST,
    F_SEC_HDR_PAST,
    F_SEC_TRAIL,
    F_USER,
    F_KEEP_MID,
    F_KEEP_LAST,
    F_SEQ_JUMP,
    F_HDR_ONLY,      // exactly E + 4 bytes, fields_len only
    F_COUNT
  } fault_e;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  int    n_errors = 0;
  string test_name;

  function automatic void fail(string msg);
    n_errors++;
    if (n_errors <= 40) $error("tb_fh_parse [%0d] %s", cycle, msg);
  endfunction

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_fh_parse: watchdog expired");
  end

  // DUT
  logic                in_valid = 1'b0;
  fh_beat_t            in_beat = '0;
  logic                in_ready;
  fh_cfg_t             cfg;
  logic [N_STREAM-1:0] eaxc_wr = '0;
  logic                flush = 1'b0;
  logic                hdr_valid;
  fh_hdr_t             hdr;
  logic                hdr_res_valid = 1'b0;
  fh_hdr_res_t         hdr_res = '0;
  logic                prb_valid;
  fh_prb_t             prb;
  logic                prb_ready = 1'b0;
  fh_evt_t             evt;
  logic                busy;

  tba_fh_parse dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (in_valid),
      .i_beat         (in_beat),
      .o_ready        (in_ready),
      .i_fh_cfg       (cfg),
      .i_eaxc_wr      (eaxc_wr),
      .i_flush        (flush),
      .o_hdr_valid    (hdr_valid),
      .o_hdr          (hdr),
      .i_hdr_res_valid(hdr_res_valid),
      .i_hdr_res      (hdr_res),
      .o_prb_valid    (prb_valid),
      .o_prb          (prb),
      .i_prb_ready    (prb_ready),
      .o_evt          (evt),
      .o_busy         (busy)
  );

  // FRAME DESCRIPTION
  class fh_section;
    bit [11:0]    section_id;
    bit           rb_bit;
    bit           sym_inc;
    bit [9:0]     start;
    bit [7:0]     num;
    bit           has_hdr;
    bit [3:0]     width;
    bit [3:0]     meth;
    bit [7:0]     rsv;
    bit           bfp;       // layout of the PRB bytes put in the frame
    int           n_put;     // PRBs put in the frame
    byte unsigned body[$];   // every PRB, udCompParam first for BFP
  endclass

  class fh_frame;
    int           id;
    fault_e       fault;
    int           intent;    // outcome the builder aimed at
    int           stream;    // stream the builder aimed at
    bit           vlan_tagged;
    bit [15:0]    tci;
    bit [47:0]    dst;
    bit [47:0]    src;
    bit [15:0]    eth_type;
    bit [3:0]     revision;
    bit [2:0]     ecpri_rsv;
    bit           c_bit;
    bit [7:0]     msg_type;
    int           p_force;   // payload size written, -1 for the true one
    bit [15:0]    pc_id;
    bit [7:0]     seq_id;
    bit           e_bit;
    bit [6:0]     subseq;
    bit           dir;
    bit [2:0]     pver;
    bit [3:0]     filt;
    bit [7:0]     frame_id;
    bit [3:0]     subframe;
    bit [5:0]     slot_id;
    bit [5:0]     symbol;
    fh_section    sec[$];
    int           n_trail;
    int           len_delta;  // bytes added (junk) or removed after the message
    int           len_force;  // frame length, -1 to follow len_delta
    bit           user;
    int           keep_beat;  // beat with a broken TKEEP, -1 for none
    bit [7:0]     keep_val;
    fh_verdict_e  verdict;
    int           n_rb;
    int           resp_extra;  // cycles added to the verdict's delay
    bit           sink_stall;  // items refused for a while from the verdict on
    byte unsigned bytes[$];
  endclass

  // MODEL OUTPUT FOR ONE FRAME
  class fh_expect;
    query_e       query;
    int           stream;
    fh_tag_t      tag;
    int           outcome;
    bit           good;
    fh_prb_t      items[$];
    int           item_end[$];  // byte after each item's last
    int           n_certain;  // leading items that must come
    int           wild_from;  // items from here on are not checked, -1 for none
    bit           seq_check;
    bit [7:0]     seq_id;
    int           step_pre;   // first failing step of 4 to 10, 0 for none
  endclass

  // SCOREBOARD RECORD
  class fh_rec;
    int        id;
    fh_frame   frame;
    fh_expect  x;
    bit        final_;       // the driver is done with it
    bit        queried;
    bit        answered;
    bit        end_seen;
    bit        outcome_seen;
    bit        seq_err;
    bit        seq_seen;
    bit        flushed;
    longint    flush_cycle;
    int        n_items;
    int        stall;
  endclass

  // BYTE HELPERS
  function automatic int byte_at(const ref byte unsigned b[$], input int i);
    return (i >= 0 && i < b.size()) ? int'(b[i]) : 0;
  endfunction

  function automatic int word_at(const ref byte unsigned b[$], input int i);
    return byte_at(b, i) * 256 + byte_at(b, i + 1);
  endfunction

  function automatic int cnt_of(fh_verdict_e v);
    case (v)
      VERDICT_EARLY:  return int'(FH_CNT_EARLY);
      VERDICT_LATE:   return int'(FH_CNT_LATE);
      VERDICT_NOT_TX: return int'(FH_CNT_NOT_TX);
      VERDICT_FORMAT: return int'(FH_CNT_FORMAT);
      default:        return NONE;
    endcase
  endfunction

  function automatic string cnt_name(int c);
    fh_cnt_e e;
    if (c == NONE) return "none";
    e = fh_cnt_e'(c);
    return e.name();
  endfunction

  // Stream of a PC_ID under the settings, -1 when no valid entry matches
  function automatic int match_stream(fh_cfg_t c, bit [15:0] pc);
    for (int s = 0; s < N_STREAM; s++) begin
      if (c.eaxc_valid[s] && ((pc & c.eaxc_mask) == (c.eaxc[s] & c.eaxc_mask))) return s;
    end
    return -1;
  endfunction

  // REFERENCE MODEL
  // Decodes the delivered bytes by the specification's tables alone. beats_sent is
  // the number of beats before a cut, sof or flush.
  function automatic fh_expect predict(fh_frame f, fh_cfg_t c, end_kind_e kind, int beats_sent,
                                       bit cut_user);
    /*verilator no_inline_task*/
    fh_expect x;
    int L;
    int nb;
    int e_off;
    int p;
    int msg_end;
    int qbeat;
    bit f4, f5, f6, f7, f8, f9, f10;
    bit p_small;
    bit known_fail;
    bit late_fail;
    bit vlan_tagged;
    int avail;
    int sect_out;
    int opt_from_byte;
    x = new();
    L = f.bytes.size();
    nb = (L + 7) / 8;
    x.outcome = NONE;
    x.good = 1'b0;
    x.n_certain = 0;
    x.wild_from = -1;
    x.seq_check = 1'b0;
    x.step_pre = 0;
    x.stream = -1;
    x.query = Q_NONE;

    vlan_tagged = (L >= 14) && (word_at(f.bytes, 12) == int'(ETH_TYPE_VLAN));
    e_off = vlan_tagged ? 18 : 14;

    // steps 4 to 10 on the whole frame
    f4 = f.user || (f.keep_beat >= 0) || (L < e_off + 4);
    f5 = 1'b0;
    if (c.mac_check) begin
      for (int k = 0; k < 6; k++) begin
        if (byte_at(f.bytes, k) != int'(c.mac[47-8*k-:8])) f5 = 1'b1;
      end
    end
    if (vlan_tagged) begin
      if (c.vlan_check && ((word_at(f.bytes, 14) & 12'hFFF) != int'(c.vlan_id))) f5 = 1'b1;
    end else if (c.vlan_check) begin
      f5 = 1'b1;
    end
    if (word_at(f.bytes, e_off - 2) != int'(ETH_TYPE_ECPRI)) f5 = 1'b1;
    f6 = ((byte_at(f.bytes, e_off) >> 4) != 1) || ((byte_at(f.bytes, e_off) & 1) != 0) ||
        (byte_at(f.bytes, e_off + 1) != 0);
    p = word_at(f.bytes, e_off + 2);
    msg_end = e_off + 4 + p;
    p_small = p < int'(MIN_PAYLOAD_BYTES);
    f7 = p_small || (L > int'(MAX_FRAME_BYTES)) ||
        !((L == msg_end) || (L == int'(MIN_FRAME_BYTES) && msg_end <= int'(MIN_FRAME_BYTES)));
    f8 = ((byte_at(f.bytes, e_off + 7) & 8'h80) == 0) || ((byte_at(f.bytes, e_off + 7) & 8'h7F) != 0);
    x.stream = match_stream(c, 16'(word_at(f.bytes, e_off + 4)));
    f9 = x.stream < 0;
    begin
      int b8;
      int w10;
      b8  = byte_at(f.bytes, e_off + 8);
      w10 = word_at(f.bytes, e_off + 10);
      f10 = ((b8 >> 7) != 1) || (((b8 >> 4) & 7) != int'(ORAN_PAYLOAD_VERSION)) || ((b8 & 15) != 0) ||
          ((w10 >> 12) >= N_SUBFRAME) || (((w10 >> 6) & 63) != 0) || ((w10 & 63) >= SYM_PER_SF_NORM);
      x.tag.frame_id = 8'(byte_at(f.bytes, e_off + 9));
      x.tag.subframe = 4'(w10 >> 12);
      x.tag.symbol = 6'(w10 & 63);
    end
    x.seq_id = 8'(byte_at(f.bytes, e_off + 6));

    if (f4) x.step_pre = 4;
    else if (f5) x.step_pre = 5;
    else if (f6) x.step_pre = 6;
    else if (f7) x.step_pre = 7;
    else if (f8) x.step_pre = 8;
    else if (f9) x.step_pre = 9;
    else if (f10) x.step_pre = 10;
    x.seq_check = (x.step_pre == 0) || (x.step_pre == 10);

    // query: steps 4 to 10 as far as the beat holding the application header's end tells
    qbeat = (e_off + 11) / 8;
    known_fail = f5 || f6 || f8 || f9 || f10 || p_small || (L < e_off + 12) ||
        (f.keep_beat >= 0 && f.keep_beat <= qbeat);
    late_fail = f.user || (f.keep_beat > qbeat) || f7;
    if (known_fail) x.query = Q_NONE;
    else if (late_fail && (nb - 1 <= qbeat || (f7 && msg_end < 8 * (qbeat + 1)))) x.query = Q_OPTIONAL;
    else x.query = Q_REQUIRED;

    // outcome before the sections
    case (x.step_pre)
      4, 7: x.outcome = int'(FH_CNT_CORRUPT);
      5: x.outcome = int'(FH_CNT_FILTERED);
      6, 8: x.outcome = int'(FH_CNT_UNSUPPORTED);
      9: x.outcome = int'(FH_CNT_UNKNOWN);
      10: x.outcome = int'(FH_CNT_FORMAT);
      default: x.outcome = cnt_of(f.verdict);
    endcase

    // sections of a frame on time
    avail = L;
    opt_from_byte = 1 << 30;
    if (late_fail) opt_from_byte = 8 * (nb - 1);
    if (L > int'(MAX_FRAME_BYTES) && opt_from_byte > 8 * (int'(MAX_FRAME_BYTES) / 8 - 1))
      opt_from_byte = 8 * (int'(MAX_FRAME_BYTES) / 8 - 1);
    sect_out = NONE;
    if (x.query != Q_NONE && f.verdict == VERDICT_ON_TIME) begin
      int  pos;
      bit  stop;
      int  hl;
      pos = e_off + 12;
      stop = 1'b0;
      hl = c.comp_hdr ? int'(SECTION_HDR_BYTES + COMP_HDR_BYTES) : int'(SECTION_HDR_BYTES);
      while (!stop) begin
        int rem;
        int start;
        int num;
        int cnt;
        int width;
        int meth;
        bit bfp;
        int pb;
        rem = msg_end - pos;
        if (rem == 0) begin
          stop = 1'b1;
        end else if (rem < int'(SECTION_HDR_BYTES) || rem < hl) begin
          sect_out = int'(FH_CNT_CORRUPT);
          stop = 1'b1;
        end else if (pos + hl > avail) begin
          stop = 1'b1;  // the frame ends inside the header, step 7 decides
        end else begin
          start = ((byte_at(f.bytes, pos + 1) & 3) << 8) | byte_at(f.bytes, pos + 2);
          num = byte_at(f.bytes, pos + 3);
          cnt = (num == 0) ? f.n_rb - start : num;
          if (c.comp_hdr) begin
            width = byte_at(f.bytes, pos + 4) >> 4;
            meth  = byte_at(f.bytes, pos + 4) & 15;
          end else begin
            width = int'(c.comp_width);
            meth  = int'(c.comp_meth);
          end
          bfp = (width == int'(UD_WIDTH_BFP)) && (meth == int'(UD_METH_BFP));
          pb = bfp ? int'(PRB_BYTES_BFP) : int'(PRB_BYTES_16);
          if ((byte_at(f.bytes, pos + 1) & 8'h0C) != 0 || start >= f.n_rb || start + cnt > f.n_rb ||
              !(bfp || (width == int'(UD_WIDTH_16) && meth == int'(UD_METH_NONE)))) begin
            sect_out = int'(FH_CNT_FORMAT);
            stop = 1'b1;
          end else if (pos + hl + cnt * pb > msg_end) begin
            sect_out = int'(FH_CNT_CORRUPT);
            stop = 1'b1;
          end else begin
            for (int j = 0; j < cnt && !stop; j++) begin
              int q;
              q = pos + hl + j * pb;
              if (bfp && (byte_at(f.bytes, q) & 15) > int'(BFP_EXP_MAX)) begin
                // the PRBs before it in its section go out, since the checks go in byte order
                sect_out = int'(FH_CNT_FORMAT);
                stop = 1'b1;
              end else if (q + pb > avail) begin
                stop = 1'b1;
              end else begin
                fh_prb_t it;
                it = '0;
                it.kind = PRB_ITEM_PRB;
                it.stream = STREAM_W'(x.stream);
                it.rb = RB_W'(start + j);
                it.bfp = bfp;
                if (bfp) begin
                  it.exponent = 4'(byte_at(f.bytes, q));
                  for (int k = 0; k < int'(PRB_BYTES_BFP) - 1; k++) it.data[8*k+:8] = 8'(byte_at(f.bytes, q + 1 + k));
                end else begin
                  for (int k = 0; k < int'(PRB_BYTES_16); k++) it.data[8*k+:8] = 8'(byte_at(f.bytes, q + k));
                end
                x.items.push_back(it);
                x.item_end.push_back(q + pb);
                if (f.keep_beat >= 0 && q + pb > 8 * f.keep_beat && x.wild_from < 0) x.wild_from = x.items.size() - 1;
                if (q + pb <= opt_from_byte && x.wild_from < 0) x.n_certain = x.items.size();
              end
            end
            pos = pos + hl + cnt * pb;
          end
        end
      end
      if (x.step_pre == 0 && sect_out != NONE) x.outcome = sect_out;
      x.good = (x.step_pre == 0) && (sect_out == NONE);
    end
    if (x.wild_from >= 0 && x.n_certain > x.wild_from) x.n_certain = x.wild_from;

    // frames the driver does not end normally
    if (kind != END_NORMAL) begin
      int got;
      got = (kind == END_DISABLED) ? L : 8 * beats_sent;
      x.good = 1'b0;
      x.seq_check = 1'b0;
      x.n_certain = 0;
      x.query = (known_fail || got < 8 * (qbeat + 1)) ? Q_NONE : Q_OPTIONAL;
      while (x.items.size() > 0 && x.item_end[x.items.size()-1] > got) begin
        void'(x.items.pop_back());
        void'(x.item_end.pop_back());
      end
      case (kind)
        END_CUT: x.outcome = cut_user ? int'(FH_CNT_OVERFLOW) : int'(FH_CNT_CORRUPT);
        END_SOF: x.outcome = int'(FH_CNT_CORRUPT);
        default: x.outcome = NONE;
      endcase
    end
    return x;
  endfunction

  // DRIVER SETTINGS
  int idle_pct = 20;
  int idle_max = 3;
  int ready_pct = 100;
  int resp_min = 1;
  int resp_max = 4;
  // The symbol unit takes a query only once the END before it has passed its
  // claim stages, which puts the answer 8 cycles after that END's handshake.
  int end_lag = 0;
  // Stream FIFO model: PRBs per minimum frame, error frames between good
  // ones, stalls on three frames in a row every stall_every frames, and a
  // run with no gap at all that measures the cycles each frame takes
  int rate_prb = 1;
  bit rate_mix = 1'b0;
  int stall_every = 0;
  int stall_cyc = 0;
  bit rate_service = 1'b0;
  bit rate_tagged = 1'b0;
  longint sink_block_until = 0;
  int fault_sent[F_COUNT];

  // SCOREBOARD
  fh_rec    recs[$];
  int       q_ptr = 0;
  int       i_ptr = 0;
  int       o_ptr = 0;
  int       s_ptr = 0;
  int       rx_sof = 0;
  int       rx_pulses = 0;
  int       rx_lag = 0;
  int       n_items = 0;
  int       n_ends = 0;
  int       n_queries = 0;
  int       outcome_hist[N_FH_CNT];
  bit [7:0] seq_exp[N_STREAM];
  bit       seq_has[N_STREAM];
  bit       throughput_check = 1'b0;
  int       max_stall = 0;
  longint   last_end_cycle = -1000;

  function automatic bit resolved(fh_rec r);
    if (!r.final_) return 1'b0;
    if (r.flushed) return !(r.queried && !r.answered);
    if (r.x.outcome != NONE && !r.outcome_seen) return 1'b0;
    if (r.x.query == Q_REQUIRED && !r.queried) return 1'b0;
    if (r.queried && !r.end_seen) return 1'b0;
    if (r.seq_err && !r.seq_seen) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit all_resolved();
    foreach (recs[k]) if (!resolved(recs[k])) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit all_resolved_before(fh_rec r);
    foreach (recs[k]) begin
      if (recs[k] == r) return 1'b1;
      if (!resolved(recs[k])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string tag_str(int stream, fh_tag_t t);
    return $sformatf("stream %0d frame %0d subframe %0d symbol %0d", stream, t.frame_id, t.subframe, t.symbol);
  endfunction

  // Queries come in frame order, so a frame passed over never asks later
  function automatic fh_rec match_query(fh_hdr_t h);
    while (q_ptr < recs.size()) begin
      fh_rec r;
      bit    same;
      r = recs[q_ptr];
      same = (int'(h.stream) == r.x.stream) && (h.tag == r.x.tag);
      if (r.flushed && cycle > r.flush_cycle) begin
        q_ptr++;
      end else if (r.x.query == Q_REQUIRED || (r.x.query == Q_OPTIONAL && same)) begin
        if (!same) begin
          fail($sformatf("frame %0d: query %s, expected %s", r.id, tag_str(h.stream, h.tag),
                         tag_str(r.x.stream, r.x.tag)));
        end
        r.queried = 1'b1;
        q_ptr++;
        return r;
      end else begin
        q_ptr++;
      end
    end
    fail($sformatf("query %s with no frame that may ask", tag_str(h.stream, h.tag)));
    return null;
  endfunction

  function automatic void take_item(fh_prb_t it);
    fh_rec r;
    int    k;
    while (i_ptr < recs.size() &&
           (recs[i_ptr].end_seen || (recs[i_ptr].flushed && cycle > recs[i_ptr].flush_cycle) ||
            (!recs[i_ptr].queried && i_ptr < q_ptr)))
      i_ptr++;
    if (i_ptr >= recs.size() || !recs[i_ptr].queried || !recs[i_ptr].answered) begin
      fail($sformatf("%s item of stream %0d with no answered frame", it.kind.name(), it.stream));
      return;
    end
    r = recs[i_ptr];
    if (int'(it.stream) != r.x.stream) fail($sformatf("frame %0d: item of stream %0d, expected %0d", r.id, it.stream, r.x.stream));
    if (it.kind == PRB_ITEM_END) begin
      n_ends++;
      last_end_cycle = cycle;
      r.end_seen = 1'b1;
      if (!r.final_ || r.flushed) fail($sformatf("frame %0d: END before the frame's end or after its flush", r.id));
      if (it.good != r.x.good) fail($sformatf("frame %0d: END good %0d, expected %0d", r.id, it.good, r.x.good));
      if (r.n_items < r.x.n_certain)
        fail($sformatf("frame %0d: END after %0d PRB items, expected at least %0d", r.id, r.n_items, r.x.n_certain));
      i_ptr++;
      return;
    end
    n_items++;
    k = r.n_items;
    r.n_items++;
    if (r.x.wild_from >= 0 && k >= r.x.wild_from) return;
    if (k >= r.x.items.size()) begin
      fail($sformatf("frame %0d: PRB item %0d (rb %0d) past the %0d expected", r.id, k, it.rb, r.x.items.size()));
    end else begin
      fh_prb_t e;
      bit      bad;
      e = r.x.items[k];
      bad = (it.rb != e.rb) || (it.bfp != e.bfp) || (it.data != e.data) || (e.bfp && it.exponent != e.exponent);
      if (bad) begin
        fail($sformatf("frame %0d: PRB item %0d rb %0d bfp %0d exp %0d, expected rb %0d bfp %0d exp %0d%s", r.id, k,
                       it.rb, it.bfp, it.exponent, e.rb, e.bfp, e.exponent, (it.data != e.data) ? ", data differs" : ""));
      end
    end
  endfunction

  // Outcome counters of one cycle against the next frames that count one
  function automatic void take_outcomes(int got[$]);
    int want[$];
    int scan;
    scan = o_ptr;
    while (want.size() < got.size()) begin
      while (scan < recs.size() && (recs[scan].x.outcome == NONE || recs[scan].flushed || recs[scan].outcome_seen)) scan++;
      if (scan >= recs.size() || !recs[scan].final_) break;
      want.push_back(recs[scan].x.outcome);
      recs[scan].outcome_seen = 1'b1;
      scan++;
    end
    while (o_ptr < recs.size() && recs[o_ptr].final_ &&
           (recs[o_ptr].x.outcome == NONE || recs[o_ptr].flushed || recs[o_ptr].outcome_seen))
      o_ptr++;
    got.sort();
    want.sort();
    if (got != want) begin
      string gs;
      string ws;
      gs = "";
      ws = "";
      foreach (got[k]) gs = {gs, " ", cnt_name(got[k])};
      foreach (want[k]) ws = {ws, " ", cnt_name(want[k])};
      fail($sformatf("outcome counters%s, expected%s (next frame %0d)", gs, (ws == "") ? " none" : ws,
                     (o_ptr < recs.size()) ? recs[o_ptr].id : -1));
    end
  endfunction

  function automatic void take_sequence();
    while (s_ptr < recs.size() && recs[s_ptr].final_ && !(recs[s_ptr].seq_err && !recs[s_ptr].seq_seen)) s_ptr++;
    if (s_ptr < recs.size() && recs[s_ptr].final_) begin
      recs[s_ptr].seq_seen = 1'b1;
      s_ptr++;
    end else begin
      fail("FH_SEQUENCE with no frame out of sequence");
    end
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      int outs[$];
      outs = {};
      if (in_valid && in_ready && in_beat.sof && !in_beat.cut) rx_sof++;
      if ($test$plusargs("trace") && in_valid && in_ready && (in_beat.sof || in_beat.last || in_beat.cut))
        $display("[%0d] beat sof %0d last %0d cut %0d user %0d keep %b", cycle, in_beat.sof, in_beat.last, in_beat.cut,
                 in_beat.user, in_beat.keep);
      if (prb_valid && prb_ready) begin
        if ($test$plusargs("trace")) $display("[%0d] item %s stream %0d rb %0d good %0d", cycle, prb.kind.name(), prb.stream, prb.rb, prb.good);
        take_item(prb);
      end
      if (evt[FH_CNT_RECEIVED]) rx_pulses++;
      if (rx_pulses > rx_sof) begin
        fail("FH_RECEIVED without a frame start");
        rx_pulses = rx_sof;
      end
      rx_lag = (rx_pulses < rx_sof) ? rx_lag + 1 : 0;
      if (rx_lag == RX_LAG_MAX) fail($sformatf("FH_RECEIVED %0d cycles behind a frame start", RX_LAG_MAX));
      for (int c = FH_CNT_EARLY; c < N_FH_CNT; c++) begin
        if (evt[c] && c != FH_CNT_SEQUENCE && c != FH_CNT_DUPLICATE && c != FH_CNT_MISSING) begin
          outs.push_back(c);
          outcome_hist[c]++;
        end
      end
      if ($test$plusargs("trace") && evt != '0) $display("[%0d] o_evt %b", cycle, evt);
      if (outs.size() > 0) take_outcomes(outs);
      if (evt[FH_CNT_SEQUENCE]) begin
        outcome_hist[FH_CNT_SEQUENCE]++;
        take_sequence();
      end
    end
  end

  // VERDICT RESPONDER
  bit end_first = 1'b0;

  function automatic bit ends_before(fh_rec r);
    foreach (recs[k]) begin
      if (recs[k] == r) return 1'b1;
      if (recs[k].answered && !recs[k].end_seen && !recs[k].flushed) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic responder();
    forever begin
      @(posedge clk);
      if (rst_n && hdr_valid && !flush) begin
        fh_rec r;
        int    d;
        r = match_query(hdr);
        n_queries++;
        if ($test$plusargs("trace")) $display("[%0d] query of frame %0d", cycle, (r != null) ? r.id : -1);
        // The symbol unit answers no query while an earlier answered frame owes
        // its END, and the parser relies on that
        while (end_first && r != null && !ends_before(r)) @(posedge clk);
        d = $urandom_range(resp_min, resp_max) + ((r != null) ? r.frame.resp_extra : 0);
        repeat (d - 1) @(posedge clk);
        while (cycle + 1 < last_end_cycle + end_lag) @(posedge clk);
        @(negedge clk);
        hdr_res_valid = 1'b1;
        hdr_res.verdict = (r != null) ? r.frame.verdict : VERDICT_LATE;
        hdr_res.n_rb = (r != null && r.frame.verdict == VERDICT_ON_TIME) ? RB_W'(r.frame.n_rb) : RB_W'($urandom());
        @(negedge clk);
        hdr_res_valid = 1'b0;
        hdr_res = fh_hdr_res_t'($urandom());
        if (r != null) r.answered = 1'b1;
        if (r != null && r.frame.sink_stall) sink_block_until = cycle + stall_cyc;
      end
    end
  endtask

  // PRB SINK
  task automatic sink();
    forever begin
      @(negedge clk);
      prb_ready = ($urandom_range(0, 99) < ready_pct) && (cycle >= sink_block_until);
    end
  endtask

  // DRIVER
  typedef enum int {
    MID_NONE,
    MID_CFG,
    MID_DISABLE,
    MID_EAXC
  } mid_e;

  class fh_plan;
    end_kind_e kind = END_NORMAL;
    int        end_after = 0;
    bit        cut_user;
    bit        flush_late;  // flush once the frame's verdict is in
    mid_e      mid = MID_NONE;
    int        mid_after = -1;
    fh_cfg_t   mid_cfg;
    int        mid_stream;
  endclass

  task automatic idle(int n);
    @(negedge clk);
    in_valid = 1'b0;
    in_beat = fh_beat_t'({$urandom(), $urandom(), $urandom()});
    repeat (n - 1) @(negedge clk);
  endtask

  // Drives at the falling edge and returns at the rising edge that takes the beat
  task automatic send_beat(fh_beat_t bt, fh_rec r);
    @(negedge clk);
    in_valid = 1'b1;
    in_beat = bt;
    forever begin
      @(posedge clk);
      if (in_ready) break;
      if (r != null) r.stall++;
    end
  endtask

  function automatic void finalize(fh_rec r);
    r.final_ = 1'b1;
    if (r.x.seq_check) begin
      int s;
      s = r.x.stream;
      r.seq_err = seq_has[s] && (seq_exp[s] != r.x.seq_id);
      seq_exp[s] = r.x.seq_id + 8'd1;
      seq_has[s] = 1'b1;
    end
    if (throughput_check && r.stall > VERDICT_STALL_MAX)
      fail($sformatf("frame %0d of %0d bytes stalled %0d cycles", r.id, r.frame.bytes.size(), r.stall));
    if (throughput_check && r.stall > max_stall) max_stall = r.stall;
  endfunction

  // The scoreboard learns of a frame's end at the next falling edge, so the
  // monitors of the rising edge that takes the last beat see it still open.
  task automatic finalize_later(fh_rec r);
    fork
      begin
        @(negedge clk);
        finalize(r);
      end
    join_none
  endtask

  // Settings as register writes give them: each eAxC entry written gets its pulse
  task automatic apply_cfg(fh_cfg_t c);
    logic [N_STREAM-1:0] wr;
    wr = '0;
    for (int s = 0; s < N_STREAM; s++) begin
      if (c.eaxc[s] != cfg.eaxc[s] || c.eaxc_valid[s] != cfg.eaxc_valid[s]) wr[s] = 1'b1;
    end
    if (c.enable && !cfg.enable) begin
      for (int s = 0; s < N_STREAM; s++) seq_has[s] = 1'b0;
    end
    cfg = c;
    eaxc_wr = wr;
    for (int s = 0; s < N_STREAM; s++) if (wr[s]) seq_has[s] = 1'b0;
    @(negedge clk);
    eaxc_wr = '0;
  endtask

  task automatic wait_quiet();
    int n;
    n = 0;
    while (!all_resolved() && n < 20000) begin
      @(negedge clk);
      n++;
    end
    repeat (QUIET_CYC) @(negedge clk);
  endtask

  task automatic send_cut(bit user, fh_rec r);
    fh_beat_t bt;
    bt = '0;
    bt.cut = 1'b1;
    bt.user = user;
    send_beat(bt, r);
  endtask

  task automatic lone_cut(bit user);
    fh_rec r;
    r = new();
    r.id = -1;
    r.x = new();
    r.x.query = Q_NONE;
    r.x.outcome = user ? int'(FH_CNT_OVERFLOW) : NONE;
    r.x.stream = -1;
    recs.push_back(r);
    send_cut(user, null);
    finalize_later(r);
  endtask

  function automatic fh_beat_t beat_of(fh_frame f, int i);
    /*verilator no_inline_task*/
    fh_beat_t bt;
    int       L;
    int       nb;
    L = f.bytes.size();
    nb = (L + 7) / 8;
    bt = '0;
    bt.sof = (i == 0);
    bt.last = (i == nb - 1);
    bt.user = bt.last && f.user;
    for (int k = 0; k < 8; k++) begin
      if (8 * i + k < L) begin
        bt.data[8*k+:8] = f.bytes[8*i+k];
        bt.keep[k] = 1'b1;
      end
    end
    if (i == f.keep_beat) bt.keep = f.keep_val;
    return bt;
  endfunction

  task automatic drive_frame(fh_frame f, fh_plan p);
    fh_rec     r;
    int        nb;
    end_kind_e kind;
    nb = (f.bytes.size() + 7) / 8;
    kind = p.kind;
    if (kind == END_FLUSH) begin
      @(negedge clk);
      in_valid = 1'b0;
      wait_quiet();
    end
    if (!cfg.enable || p.mid == MID_DISABLE) kind = END_DISABLED;
    r = new();
    r.id = f.id;
    r.frame = f;
    r.x = predict(f, cfg, kind, p.end_after, p.cut_user);
    fault_sent[f.fault]++;
    if (kind == END_NORMAL && (r.x.outcome != f.intent || ((r.x.step_pre == 0 || r.x.step_pre == 10) && r.x.stream != f.stream))) begin
      fail($sformatf("testbench: frame %0d with %s built for %s of stream %0d, the model gives %s of stream %0d", f.id,
                     f.fault.name(), cnt_name(f.intent), f.stream, cnt_name(r.x.outcome), r.x.stream));
    end
    recs.push_back(r);
    if ($test$plusargs("trace")) $display("[%0d] frame %0d: %s, %0d bytes, %s, %s, %s, mid %s at %0d", cycle, f.id, f.fault.name(),
        f.bytes.size(), kind.name(), r.x.query.name(), cnt_name(r.x.outcome), p.mid.name(), p.mid_after);
    for (int i = 0; i < nb; i++) begin
      if ((kind == END_CUT || kind == END_SOF || kind == END_FLUSH) && i == p.end_after) begin
        if (kind == END_CUT) begin
          if ($urandom_range(0, 1)) idle($urandom_range(1, idle_max));
          send_cut(p.cut_user, r);
          finalize_later(r);
          return;
        end else if (kind == END_SOF) begin
          finalize_later(r);
          return;
        end else begin
          int n;
          n = 0;
          idle(1);
          while (p.flush_late && !r.answered && n < 400) begin
            @(negedge clk);
            n++;
          end
          if ($test$plusargs("trace")) $display("[%0d] flush in frame %0d", cycle, r.id);
          flush = 1'b1;
          r.flushed = 1'b1;
          r.flush_cycle = cycle;
          @(negedge clk);
          flush = 1'b0;
        end
      end
      if (i > 0 && i == p.mid_after) begin
        int n;
        idle(1);
        n = 0;
        while (n < 20000 && !all_resolved_before(r)) begin
          @(negedge clk);
          n++;
        end
        case (p.mid)
          MID_CFG: apply_cfg(p.mid_cfg);
          MID_DISABLE: cfg.enable = 1'b0;
          MID_EAXC: begin
            eaxc_wr[p.mid_stream] = 1'b1;
            seq_has[p.mid_stream] = 1'b0;
            @(negedge clk);
            eaxc_wr = '0;
          end
          default: ;
        endcase
      end else if (i > 0 && $urandom_range(0, 99) < idle_pct) begin
        idle($urandom_range(1, idle_max));
      end
      send_beat(beat_of(f, i), r);
    end
    finalize_later(r);
  endtask

  // STREAM FIFO MODEL
  // Entries arrive on a fixed schedule whatever the ready, and the model
  // counts what has arrived and not been taken.
  fh_beat_t fifo_beat[$];
  fh_rec    fifo_rec[$];  // the frame of each last beat, else null
  int       fifo_peak = 0;
  bit       fifo_over = 1'b0;
  fh_frame  rate_frames[$];
  bit       rate_on = 1'b0;

  longint   sof_first = -1;
  longint   sof_last = -1;
  int       sof_taken = 0;

  always @(posedge clk) begin
    if (rst_n && fifo_beat.size() > 0 && in_valid && in_ready) begin
      fh_rec r;
      if (fifo_beat[0].sof) begin
        if (sof_first < 0) sof_first = cycle;
        sof_last = cycle;
        sof_taken++;
      end
      void'(fifo_beat.pop_front());
      r = fifo_rec.pop_front();
      if (r != null) finalize_later(r);
    end
  end

  task automatic rate_push(fh_beat_t bt, fh_rec r);
    fifo_beat.push_back(bt);
    fifo_rec.push_back(r);
  endtask

  // Tenths of a core cycle a frame of L bytes and its 20 idle bytes take at
  // 402.84 MHz, rounded down: 122 for L = 60
  function automatic int line_tenths(int len);
    return int'((longint'(len + 20) * 64'd4915200) / 64'd3222720);
  endfunction

  // Each frame's entries arrive one per cycle, then the line stays idle for
  // the rest of the frame's time on the line, so the sum of frame times stays
  // within a cycle of the exact one. With rate_service every entry arrives at
  // once and the run measures how fast the core side takes them.
  // Occupancy is checked at the falling edge, after the rising edge's
  // arrival and take, to avoid counting an entry taken in its arrival cycle.
  longint line_sum = 0;
  longint line_acc = 0;

  task automatic rate_drive();
    rate_on = 1'b1;
    fork
      forever begin
        @(negedge clk);
        if (fifo_beat.size() > fifo_peak) fifo_peak = fifo_beat.size();
        if (fifo_beat.size() > STREAM_FIFO_DEPTH && !fifo_over && !rate_service) begin
          fifo_over = 1'b1;
          fail($sformatf("stream FIFO over %0d entries, %0d frames sent", STREAM_FIFO_DEPTH, recs.size()));
        end
        in_valid = (fifo_beat.size() > 0);
        in_beat  = in_valid ? fifo_beat[0] : '0;
      end
    join_none
    foreach (rate_frames[k]) begin
      fh_frame f;
      fh_rec   r;
      int      nb;
      longint  cyc;
      f = rate_frames[k];
      nb = (f.bytes.size() + 7) / 8;
      r = new();
      r.id = f.id;
      r.frame = f;
      r.x = predict(f, cfg, END_NORMAL, 0, 1'b0);
      fault_sent[f.fault]++;
      recs.push_back(r);
      line_sum += line_tenths(f.bytes.size());
      cyc = line_sum / 10 - line_acc / 10;
      line_acc = line_sum;
      if (rate_service) begin
        for (int i = 0; i < nb; i++) rate_push(beat_of(f, i), (i == nb - 1) ? r : null);
      end else begin
        for (int i = 0; i < nb; i++) begin
          @(posedge clk);
          rate_push(beat_of(f, i), (i == nb - 1) ? r : null);
        end
        repeat (cyc - nb) @(posedge clk);
      end
    end
    while (fifo_beat.size() > 0) @(posedge clk);
  endtask

  // OPERATIONS
  // The tests queue their frames and settings, and one executor drives them,
  // so the simulator builds the timed driver tasks once.
  typedef enum int {
    OP_FRAME,
    OP_CFG,
    OP_FLUSH,
    OP_CUT,
    OP_EAXC,
    OP_KNOBS
  } op_e;

  class fh_op;
    op_e     kind;
    fh_frame frame;
    fh_plan  plan;
    fh_cfg_t cfg;
    bit      user;
    int      stream;
    int      idle;
    int      ready;
    bit      throughput;
  endclass

  // STIMULUS
  // Builds the frames from the field tables and queues them with the settings
  // and events around them, ahead of the executor that drives them.
  class fh_stim;
    int       frame_count = 0;
    int       tag_count = 0;
    bit [7:0] tx_seq[N_STREAM];
    int       max_prb = 6;
    int       verdict_pct = 15;  // frames with a verdict other than on time
    int       n_bad = 0;         // frames the builder could not make as asked
    bit       hdr_only_rev = 1'b0;  // F_HDR_ONLY with an eCPRI header fault

    function int pick_n_rb();
      int counts[6] = '{6, 15, 25, 50, 75, 100};
      if ($urandom_range(0, 3) == 0) return $urandom_range(6, 100);
      return counts[$urandom_range(0, 5)];
    endfunction

    function fh_cfg_t random_cfg();
      fh_cfg_t c;
      c = '0;
      c.enable = 1'b1;
      c.mac_check = 1'($urandom_range(0, 1));
      c.vlan_check = ($urandom_range(0, 3) == 0);
      c.comp_hdr = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 2) == 0) begin
        c.comp_width = UD_WIDTH_16;
        c.comp_meth = UD_METH_NONE;
      end else begin
        c.comp_width = UD_WIDTH_BFP;
        c.comp_meth = UD_METH_BFP;
      end
      c.mac = {$urandom(), 16'($urandom())};
      c.vlan_id = 12'($urandom());
      c.eaxc_mask = ($urandom_range(0, 2) == 0) ? 16'($urandom() | 32'h0000_F0F0) : 16'hFFFF;
      for (int s = 0; s < N_STREAM; s++) begin
        bit clash;
        do begin
          c.eaxc[s] = 16'($urandom());
          clash = 1'b0;
          for (int t = 0; t < s; t++) begin
            if ((c.eaxc[t] & c.eaxc_mask) == (c.eaxc[s] & c.eaxc_mask)) clash = 1'b1;
          end
        end while (clash);
        c.eaxc_valid[s] = ($urandom_range(0, 7) != 0);
      end
      c.eaxc_valid[$urandom_range(0, N_STREAM - 1)] = 1'b1;
      return c;
    endfunction

    function bit cfg_bfp(fh_cfg_t c);
      return c.comp_width == UD_WIDTH_BFP && c.comp_meth == UD_METH_BFP;
    endfunction

    // 24 nine-bit mantissas, I0 Q0 .. I11 Q11, packed from bit 7 of the first byte
    function void put_bfp_prb(fh_section s, int e);
      logic [215:0] bits;
      int           directed[4] = '{-256, 255, 0, -1};
      s.body.push_back({4'($urandom()), 4'(e)});
      for (int k = 0; k < 24; k++) begin
        int m;
        m = ($urandom_range(0, 3) == 0) ? directed[$urandom_range(0, 3)] : $urandom_range(0, 511) - 256;
        bits[215-9*k-:9] = 9'(m);
      end
      for (int k = 0; k < 27; k++) s.body.push_back(bits[215-8*k-:8]);
    endfunction

    function void put_16_prb(fh_section s);
      for (int k = 0; k < int'(PRB_BYTES_16); k++) s.body.push_back(8'($urandom()));
    endfunction

    function fh_section new_section(fh_cfg_t c, int n_rb, int start, int cnt, bit bfp);
      fh_section s;
      s = new();
      s.section_id = 12'($urandom());
      s.has_hdr = c.comp_hdr;
      s.bfp = bfp;
      s.width = bfp ? UD_WIDTH_BFP : UD_WIDTH_16;
      s.meth = bfp ? UD_METH_BFP : UD_METH_NONE;
      s.rsv = 8'($urandom());
      s.start = 10'(start);
      s.num = 8'(cnt);
      if (cnt == n_rb - start && $urandom_range(0, 1) == 0) s.num = 8'd0;
      s.n_put = cnt;
      for (int j = 0; j < cnt; j++) begin
        if (bfp) put_bfp_prb(s, $urandom_range(0, BFP_EXP_MAX));
        else put_16_prb(s);
      end
      return s;
    endfunction

    function bit pick_bfp(fh_cfg_t c);
      if (!c.comp_hdr) return cfg_bfp(c);
      return $urandom_range(0, 3) != 0;
    endfunction

    function fh_section random_section(fh_cfg_t c, int n_rb, int budget);
      int start;
      int cnt;
      start = $urandom_range(0, n_rb - 1);
      cnt = $urandom_range(1, (n_rb - start < budget) ? n_rb - start : budget);
      return new_section(c, n_rb, start, cnt, pick_bfp(c));
    endfunction

    function int pick_stream(fh_cfg_t c);
      int s;
      do s = $urandom_range(0, N_STREAM - 1); while (!c.eaxc_valid[s]);
      return s;
    endfunction

    // A frame that passes every check on time, with its fault applied
    function fh_frame new_frame(fh_cfg_t c, fault_e fault);
      fh_frame f;
      int      budget;
      int      n_sec;
      f = new();
      f.id = frame_count++;
      f.keep_beat = -1;
      f.p_force = -1;
      f.len_force = -1;
      f.verdict = VERDICT_ON_TIME;
      f.n_rb = pick_n_rb();
      f.stream = pick_stream(c);
      f.pc_id = (c.eaxc[f.stream] & c.eaxc_mask) | (16'($urandom()) & ~c.eaxc_mask);
      f.vlan_tagged = c.vlan_check || ($urandom_range(0, 3) == 0);
      f.tci = {4'($urandom()), c.vlan_check ? c.vlan_id : 12'($urandom())};
      f.dst = (c.mac_check || $urandom_range(0, 1)) ? c.mac : {$urandom(), 16'($urandom())};
      f.src = {$urandom(), 16'($urandom())};
      f.eth_type = ETH_TYPE_ECPRI;
      f.revision = ECPRI_REVISION;
      f.msg_type = ECPRI_MSG_IQ;
      f.e_bit = 1'b1;
      f.dir = 1'b1;
      f.pver = ORAN_PAYLOAD_VERSION;
      f.frame_id = 8'(tag_count / 140);
      f.subframe = 4'((tag_count / 14) % 10);
      f.symbol = 6'(tag_count % 14);
      tag_count++;
      budget = max_prb;
      n_sec = $urandom_range(1, 3);
      for (int k = 0; k < n_sec && budget > 0; k++) begin
        fh_section s;
        s = random_section(c, f.n_rb, budget);
        budget -= s.n_put;
        f.sec.push_back(s);
      end
      if ($urandom_range(0, 99) < verdict_pct) f.verdict = fh_verdict_e'($urandom_range(1, 4));
      apply_fault(f, c, fault);
      if (match_stream(c, f.pc_id) >= 0) f.stream = match_stream(c, f.pc_id);
      f.seq_id = tx_seq[f.stream];
      tx_seq[f.stream]++;
      if (fault == F_SEQ_JUMP) begin
        f.seq_id += 8'($urandom_range(1, 255));
        tx_seq[f.stream] = f.seq_id + 8'd1;
      end
      build(f);
      return f;
    endfunction

    function int pass_intent(fh_frame f);
      return cnt_of(f.verdict);
    endfunction

    // Message length of the frame as built so far, for the length faults
    function int msg_len(fh_frame f);
      int n;
      n = (f.vlan_tagged ? 18 : 14) + 12 + f.n_trail;
      foreach (f.sec[k]) n += int'(SECTION_HDR_BYTES) + (f.sec[k].has_hdr ? int'(COMP_HDR_BYTES) : 0) + f.sec[k].body.size();
      return n;
    endfunction

    function void small_frame(fh_frame f, fh_cfg_t c);
      f.sec = {};
      f.sec.push_back(new_section(c, f.n_rb, $urandom_range(0, f.n_rb - 1), 1, 1'b1));
    endfunction

    function void apply_fault(fh_frame f, fh_cfg_t c, fault_e fault);
      int pass;
      int k;
      pass = pass_intent(f);
      f.fault = fault;
      f.intent = pass;
      k = $urandom_range(0, f.sec.size() - 1);
      case (fault)
        F_MAC: begin
          f.dst = c.mac ^ (48'd1 << $urandom_range(0, 47));
          if (c.mac_check) f.intent = FH_CNT_FILTERED;
        end
        F_VLAN_ID: begin
          f.vlan_tagged = 1'b1;
          f.tci[11:0] = c.vlan_id ^ 12'($urandom_range(1, 4095));
          if (c.vlan_check) f.intent = FH_CNT_FILTERED;
        end
        F_VLAN_UNTAGGED: begin
          f.vlan_tagged = 1'b0;
          if (c.vlan_check) f.intent = FH_CNT_FILTERED;
        end
        F_VLAN_TAGGED: f.vlan_tagged = 1'b1;
        F_ETYPE: begin
          do f.eth_type = 16'($urandom()); while (f.eth_type == ETH_TYPE_ECPRI || f.eth_type == ETH_TYPE_VLAN);
          f.intent = FH_CNT_FILTERED;
        end
        F_ETYPE_TAG2: begin
          f.vlan_tagged = 1'b1;
          f.eth_type = ETH_TYPE_VLAN;
          f.intent = FH_CNT_FILTERED;
        end
        F_REVISION: begin
          do f.revision = 4'($urandom()); while (f.revision == ECPRI_REVISION);
          f.intent = FH_CNT_UNSUPPORTED;
        end
        F_CBIT: begin
          f.c_bit = 1'b1;
          f.intent = FH_CNT_UNSUPPORTED;
        end
        F_MSGTYPE: begin
          f.msg_type = 8'($urandom_range(1, 255));
          f.intent = FH_CNT_UNSUPPORTED;
        end
        F_RSV_BITS: f.ecpri_rsv = 3'($urandom_range(1, 7));
        F_P_SMALL: begin
          f.p_force = $urandom_range(0, MIN_PAYLOAD_BYTES - 1);
          f.intent = FH_CNT_CORRUPT;
        end
        F_LEN_LONG: begin
          int n;
          n = msg_len(f);
          f.len_delta = $urandom_range(1, 16);
          if (n + f.len_delta == int'(MIN_FRAME_BYTES)) f.len_delta++;
          f.intent = FH_CNT_CORRUPT;
        end
        F_LEN_SHORT: begin
          int n;
          n = msg_len(f);
          f.len_delta = -$urandom_range(1, (n - 18 < 40) ? n - 18 : 40);
          f.intent = FH_CNT_CORRUPT;
        end
        F_PAD60, F_PAD_SHORT: begin
          if ((c.comp_hdr || cfg_bfp(c)) && !c.vlan_check) begin
            f.vlan_tagged = 1'b0;
            small_frame(f, c);
            if (fault == F_PAD60) begin
              f.len_force = MIN_FRAME_BYTES;
            end else begin
              do f.len_force = $urandom_range(msg_len(f) + 1, 66); while (f.len_force == int'(MIN_FRAME_BYTES));
              f.intent = FH_CNT_CORRUPT;
            end
          end else begin
            f.fault = F_NONE;
          end
        end
        F_PAD_BAD: begin
          while (msg_len(f) <= int'(MIN_FRAME_BYTES)) f.sec.push_back(random_section(c, f.n_rb, 2));
          f.len_force = MIN_FRAME_BYTES;
          f.intent = FH_CNT_CORRUPT;
        end
        F_HUGE: begin
          f.n_rb = MAX_RB;
          f.sec = {};
          while (msg_len(f) <= int'(MAX_FRAME_BYTES)) f.sec.push_back(new_section(c, f.n_rb, 0, MAX_RB, pick_bfp(c)));
          f.intent = FH_CNT_CORRUPT;
        end
        F_TINY: begin
          f.len_force = $urandom_range(1, (f.vlan_tagged ? 18 : 14) + 3);
          f.intent = FH_CNT_CORRUPT;
        end
        F_HDR_ONLY: begin
          // not short at step 4, so the address and eCPRI checks decide first
          f.len_force = (f.vlan_tagged ? 18 : 14) + 4;
          f.intent = FH_CNT_CORRUPT;
          if (c.mac_check) begin
            f.dst = c.mac ^ (48'd1 << $urandom_range(0, 47));
            f.intent = FH_CNT_FILTERED;
          end else if (hdr_only_rev) begin
            case ($urandom_range(0, 2))
              0: do f.revision = 4'($urandom()); while (f.revision == ECPRI_REVISION);
              1: f.c_bit = 1'b1;
              default: f.msg_type = 8'($urandom_range(1, 255));
            endcase
            f.intent = FH_CNT_UNSUPPORTED;
          end
        end
        F_EBIT: begin
          f.e_bit = 1'b0;
          f.intent = FH_CNT_UNSUPPORTED;
        end
        F_SUBSEQ: begin
          f.subseq = 7'($urandom_range(1, 127));
          f.intent = FH_CNT_UNSUPPORTED;
        end
        F_EAXC_UNKNOWN, F_EAXC_INVALID: begin
          int s;
          int tries;
          s = -1;
          for (int t = 0; t < N_STREAM; t++) if (!c.eaxc_valid[t] && s < 0) s = t;
          tries = 0;
          if (fault == F_EAXC_INVALID && s >= 0) f.pc_id = c.eaxc[s];
          while (match_stream(c, f.pc_id) >= 0 && tries < 1000) begin
            f.pc_id = 16'($urandom());
            tries++;
          end
          f.intent = (match_stream(c, f.pc_id) >= 0) ? pass : FH_CNT_UNKNOWN;
          if (f.intent != FH_CNT_UNKNOWN) f.fault = F_NONE;
        end
        F_EAXC_LOWEST, F_EAXC_MASKED: begin
          // any PC_ID under the mask; the lowest matching entry takes it, so aim at the upper of two equal entries
          int target;
          target = f.stream;
          if (fault == F_EAXC_LOWEST) begin
            for (int s2 = 1; s2 < N_STREAM; s2++) begin
              for (int s1 = 0; s1 < s2; s1++) begin
                if (c.eaxc_valid[s1] && c.eaxc_valid[s2] && ((c.eaxc[s1] & c.eaxc_mask) == (c.eaxc[s2] & c.eaxc_mask)))
                  target = s2;
              end
            end
          end
          f.pc_id = (c.eaxc[target] & c.eaxc_mask) | (16'($urandom()) & ~c.eaxc_mask);
        end
        F_DIR: begin
          f.dir = 1'b0;
          f.intent = FH_CNT_FORMAT;
        end
        F_PVER: begin
          do f.pver = 3'($urandom()); while (f.pver == ORAN_PAYLOAD_VERSION);
          f.intent = FH_CNT_FORMAT;
        end
        F_FILT: begin
          f.filt = 4'($urandom_range(1, 15));
          f.intent = FH_CNT_FORMAT;
        end
        F_SUBFRAME: begin
          f.subframe = 4'($urandom_range(10, 15));
          f.intent = FH_CNT_FORMAT;
        end
        F_SLOT: begin
          f.slot_id = 6'($urandom_range(1, 63));
          f.intent = FH_CNT_FORMAT;
        end
        F_SYMBOL: begin
          f.symbol = 6'($urandom_range(14, 63));
          f.intent = FH_CNT_FORMAT;
        end
        F_NOT_TX, F_EARLY, F_LATE, F_VFORMAT: begin
          f.verdict = (fault == F_EARLY) ? VERDICT_EARLY : (fault == F_LATE) ? VERDICT_LATE :
              (fault == F_NOT_TX) ? VERDICT_NOT_TX : VERDICT_FORMAT;
          f.intent = cnt_of(f.verdict);
        end
        default: ;
      endcase

      // section faults count only on time
      if (fault >= F_SEC_RB && fault <= F_SEC_TRAIL) begin
        int sect_intent;
        sect_intent = NONE;
        case (fault)
          F_SEC_RB: begin
            f.sec[k].rb_bit = 1'b1;
            sect_intent = FH_CNT_FORMAT;
          end
          F_SEC_SYMINC: begin
            f.sec[k].sym_inc = 1'b1;
            sect_intent = FH_CNT_FORMAT;
          end
          F_SEC_START, F_SEC_START_NRB: begin
            f.sec[k] = new_section(c, f.n_rb, 0, 1, f.sec[k].bfp);
            f.sec[k].start = (fault == F_SEC_START_NRB) ? 10'(f.n_rb) : 10'($urandom_range(f.n_rb, 1023));
            // numPrbu 0 at the RB count would be a section of no PRBs
            if ($urandom_range(0, 1)) begin
              f.sec[k].num = 8'd0;
              f.sec[k].n_put = 0;
              f.sec[k].body = {};
            end
            sect_intent = FH_CNT_FORMAT;
          end
          F_SEC_COUNT: begin
            int start;
            int cnt;
            start = $urandom_range(f.n_rb - 3 > 0 ? f.n_rb - 3 : 0, f.n_rb - 1);
            cnt = f.n_rb - start + $urandom_range(1, 3);
            f.sec[k] = new_section(c, f.n_rb, start, cnt, f.sec[k].bfp);
            // in the last section, too few PRBs as well: the field check comes first
            if (k == f.sec.size() - 1 && $urandom_range(0, 1)) begin
              int pb;
              pb = f.sec[k].bfp ? int'(PRB_BYTES_BFP) : int'(PRB_BYTES_16);
              f.sec[k].n_put = $urandom_range(0, cnt - 1);
              while (f.sec[k].body.size() > f.sec[k].n_put * pb) void'(f.sec[k].body.pop_back());
            end
            sect_intent = FH_CNT_FORMAT;
          end
          F_SEC_NUM0: begin
            int start;
            start = $urandom_range(f.n_rb - max_prb > 0 ? f.n_rb - max_prb : 0, f.n_rb - 1);
            f.sec[k] = new_section(c, f.n_rb, start, f.n_rb - start, f.sec[k].bfp);
            f.sec[k].num = 8'd0;
          end
          F_SEC_WIDTH, F_SEC_METH: begin
            if (c.comp_hdr) begin
              if (fault == F_SEC_WIDTH) begin
                do f.sec[k].width = 4'($urandom()); while (f.sec[k].width == UD_WIDTH_BFP || f.sec[k].width == UD_WIDTH_16);
              end else begin
                do f.sec[k].meth = 4'($urandom()); while (f.sec[k].meth == (f.sec[k].bfp ? UD_METH_BFP : UD_METH_NONE));
              end
              sect_intent = FH_CNT_FORMAT;
            end else begin
              f.fault = F_NONE;
            end
          end
          F_SEC_REG: begin
            if (!c.comp_hdr && !cfg_bfp(c) && !(c.comp_width == UD_WIDTH_16 && c.comp_meth == UD_METH_NONE)) begin
              sect_intent = FH_CNT_FORMAT;
            end else begin
              f.fault = F_NONE;
            end
          end
          F_SEC_EXP: begin
            int bk;
            bk = -1;
            foreach (f.sec[j]) if (f.sec[j].bfp && bk < 0) bk = j;
            if (bk < 0 && c.comp_hdr) begin
              bk = k;
              f.sec[bk] = new_section(c, f.n_rb, f.sec[k].start, f.sec[k].n_put, 1'b1);
            end
            if (bk >= 0) begin
              int j;
              j = $urandom_range(0, f.sec[bk].n_put - 1);
              f.sec[bk].body[j*PRB_BYTES_BFP][3:0] = 4'($urandom_range(BFP_EXP_MAX + 1, 15));
              sect_intent = FH_CNT_FORMAT;
            end else begin
              f.fault = F_NONE;
            end
          end
          F_SEC_16: begin
            if (c.comp_hdr) f.sec[k] = new_section(c, f.n_rb, f.sec[k].start, f.sec[k].n_put, 1'b0);
            else if (cfg_bfp(c)) f.fault = F_NONE;
          end
          F_SEC_PAST: begin
            fh_section s;
            int        pb;
            s = f.sec[f.sec.size()-1];
            pb = s.bfp ? int'(PRB_BYTES_BFP) : int'(PRB_BYTES_16);
            s.n_put = $urandom_range(0, s.n_put - 1);
            while (s.body.size() > s.n_put * pb) void'(s.body.pop_back());
            sect_intent = FH_CNT_CORRUPT;
          end
          F_SEC_HDR_PAST: begin
            f.n_trail = c.comp_hdr ? $urandom_range(4, 5) : $urandom_range(1, 3);
            sect_intent = FH_CNT_CORRUPT;
          end
          F_SEC_TRAIL: begin
            f.n_trail = $urandom_range(1, 3);
            sect_intent = FH_CNT_CORRUPT;
          end
          default: ;
        endcase
        if (f.verdict == VERDICT_ON_TIME && sect_intent != NONE) f.intent = sect_intent;
      end

      case (fault)
        F_USER: begin
          f.user = 1'b1;
          f.intent = FH_CNT_CORRUPT;
        end
        F_KEEP_MID, F_KEEP_LAST: f.intent = FH_CNT_CORRUPT;  // beat chosen in build
        default: ;
      endcase
    endfunction

    function void build(fh_frame f);
      byte unsigned b[$];
      int           e_off;
      int           p;
      int           nb;
      b = {};
      for (int k = 0; k < 6; k++) b.push_back(f.dst[47-8*k-:8]);
      for (int k = 0; k < 6; k++) b.push_back(f.src[47-8*k-:8]);
      if (f.vlan_tagged) begin
        b.push_back(ETH_TYPE_VLAN[15:8]);
        b.push_back(ETH_TYPE_VLAN[7:0]);
        b.push_back(f.tci[15:8]);
        b.push_back(f.tci[7:0]);
      end
      b.push_back(f.eth_type[15:8]);
      b.push_back(f.eth_type[7:0]);
      e_off = b.size();
      b.push_back({f.revision, f.ecpri_rsv, f.c_bit});
      b.push_back(f.msg_type);
      b.push_back(8'h00);
      b.push_back(8'h00);
      b.push_back(f.pc_id[15:8]);
      b.push_back(f.pc_id[7:0]);
      b.push_back(f.seq_id);
      b.push_back({f.e_bit, f.subseq});
      b.push_back({f.dir, f.pver, f.filt});
      b.push_back(f.frame_id);
      b.push_back({f.subframe, f.slot_id[5:2]});
      b.push_back({f.slot_id[1:0], f.symbol});
      foreach (f.sec[k]) begin
        fh_section s;
        s = f.sec[k];
        b.push_back(s.section_id[11:4]);
        b.push_back({s.section_id[3:0], s.rb_bit, s.sym_inc, s.start[9:8]});
        b.push_back(s.start[7:0]);
        b.push_back(s.num);
        if (s.has_hdr) begin
          b.push_back({s.width, s.meth});
          b.push_back(s.rsv);
        end
        foreach (s.body[j]) b.push_back(s.body[j]);
      end
      for (int k = 0; k < f.n_trail; k++) b.push_back(8'($urandom()));
      p = b.size() - e_off - 4;
      if (f.p_force >= 0) p = f.p_force;
      b[e_off+2] = 8'(p >> 8);
      b[e_off+3] = 8'(p);
      if (f.len_force >= 0) begin
        while (b.size() > f.len_force) void'(b.pop_back());
        while (b.size() < f.len_force) b.push_back(8'h00);
      end else if (f.len_delta < 0) begin
        repeat (-f.len_delta) void'(b.pop_back());
      end else begin
        repeat (f.len_delta) b.push_back(8'($urandom()));
      end
      f.bytes = b;
      nb = (b.size() + 7) / 8;
      if (f.fault == F_KEEP_MID) begin
        if (nb >= 2) begin
          f.keep_beat = $urandom_range(0, nb - 2);
          f.keep_val = 8'($urandom_range(0, 254));
        end else begin
          f.fault = F_NONE;
          f.intent = pass_intent(f);
        end
      end else if (f.fault == F_KEEP_LAST) begin
        f.keep_beat = nb - 1;
        do f.keep_val = 8'($urandom()); while ((f.keep_val & (f.keep_val + 8'd1)) == 8'd0);
      end
    endfunction

    fh_op    ops[$];
    fh_cfg_t pcfg;  // settings once the queued operations have run

    function void push_frame(fh_frame f, fh_plan p);
      fh_op op;
      op = new();
      op.kind = OP_FRAME;
      op.frame = f;
      op.plan = p;
      ops.push_back(op);
      if (p.mid == MID_DISABLE) pcfg.enable = 1'b0;
      if (p.mid == MID_CFG) pcfg = p.mid_cfg;
    endfunction

    function void send(fh_frame f);
      fh_plan p;
      p = new();
      push_frame(f, p);
    endfunction

    // Settings between frames, applied once every earlier frame has been checked
    function void set_cfg(fh_cfg_t c);
      fh_op op;
      if (c == pcfg) return;
      op = new();
      op.kind = OP_CFG;
      op.cfg = c;
      ops.push_back(op);
      pcfg = c;
    endfunction

    function void push_simple(op_e kind, int stream, bit user);
      fh_op op;
      op = new();
      op.kind = kind;
      op.stream = stream;
      op.user = user;
      ops.push_back(op);
    endfunction

    function void push_knobs(int idle, int ready, bit throughput);
      fh_op op;
      op = new();
      op.kind = OP_KNOBS;
      op.idle = idle;
      op.ready = ready;
      op.throughput = throughput;
      ops.push_back(op);
    endfunction

    // SETTINGS A FAULT NEEDS
    function fh_cfg_t cfg_for(fault_e fault, int rep);
      fh_cfg_t c;
      c = pcfg;
      if (!c.comp_hdr && !(cfg_bfp(c) || (c.comp_width == UD_WIDTH_16 && c.comp_meth == UD_METH_NONE))) begin
        c.comp_width = UD_WIDTH_BFP;
        c.comp_meth = UD_METH_BFP;
      end
      case (fault)
        F_MAC: c.mac_check = rep[0];
        F_HDR_ONLY: begin
          c.mac_check = (rep % 3 == 1);
          hdr_only_rev = (rep % 3 == 2);
        end
        F_VLAN_ID, F_VLAN_UNTAGGED, F_VLAN_TAGGED, F_ETYPE_TAG2: c.vlan_check = rep[0];
        F_EAXC_INVALID: begin
          c.eaxc_valid = '1;
          c.eaxc_valid[$urandom_range(0, N_STREAM - 1)] = 1'b0;
        end
        F_EAXC_LOWEST, F_EAXC_MASKED: begin
          int s1;
          int s2;
          c.eaxc_mask = 16'($urandom()) | 16'h0101;
          c.eaxc_valid = '1;
          if (fault == F_EAXC_LOWEST) begin
            s1 = $urandom_range(0, N_STREAM - 2);
            s2 = $urandom_range(s1 + 1, N_STREAM - 1);
            c.eaxc[s2] = (c.eaxc[s1] & c.eaxc_mask) | (16'($urandom()) & ~c.eaxc_mask);
          end
        end
        F_SEC_WIDTH, F_SEC_METH, F_SEC_HDR_PAST: c.comp_hdr = 1'b1;
        F_SEC_16: begin
          c.comp_hdr = rep[0];
          if (!c.comp_hdr) begin
            c.comp_width = UD_WIDTH_16;
            c.comp_meth = UD_METH_NONE;
          end
        end
        F_SEC_REG: begin
          c.comp_hdr = 1'b0;
          do begin
            c.comp_width = 4'($urandom());
            c.comp_meth = 4'($urandom());
          end while ((c.comp_width == UD_WIDTH_BFP && c.comp_meth == UD_METH_BFP) ||
                     (c.comp_width == UD_WIDTH_16 && c.comp_meth == UD_METH_NONE));
        end
        F_PAD60, F_PAD_SHORT, F_SEC_EXP: begin
          c.comp_hdr = rep[0];
          if (fault != F_SEC_EXP) c.vlan_check = 1'b0;
          c.comp_width = UD_WIDTH_BFP;
          c.comp_meth = UD_METH_BFP;
        end
        default: ;
      endcase
      return c;
    endfunction

    // TESTS
    function void run_faults(fault_e list[$], int reps);
      foreach (list[k]) begin
        for (int rep = 0; rep < reps; rep++) begin
          set_cfg(cfg_for(list[k], rep));
          send(new_frame(pcfg, list[k]));
        end
      end
    endfunction

    function fault_e random_fault();
      fault_e fault;
      if ($urandom_range(0, 2) == 0) return F_NONE;
      fault = fault_e'($urandom_range(1, F_SEQ_JUMP));
      if (fault == F_HUGE && $urandom_range(0, 3) != 0) fault = F_NONE;
      return fault;
    endfunction

    function void run_mix(int n);
      for (int k = 0; k < n; k++) begin
        fault_e fault;
        fault = random_fault();
        if ($urandom_range(0, 15) == 0) set_cfg(random_cfg());
        set_cfg(cfg_for(fault, $urandom_range(0, 1)));
        send(new_frame(pcfg, fault));
      end
    endfunction

    // Cuts a frame to 1 to 8 bytes, too short for any header
    function void one_beat(fh_frame f);
      int len;
      len = $urandom_range(1, 8);
      f.keep_beat = -1;
      f.user = 1'($urandom_range(0, 3) == 0);
      while (f.bytes.size() > len) void'(f.bytes.pop_back());
      f.fault = F_TINY;
      f.intent = FH_CNT_CORRUPT;
    endfunction

    function fh_frame event_frame();
      fault_e fault;
      fault = ($urandom_range(0, 3) == 0) ? random_fault() : F_NONE;
      set_cfg(cfg_for(fault, $urandom_range(0, 1)));
      return new_frame(pcfg, fault);
    endfunction

    // Cut marks of either kind, inside and outside frames
    function void run_cut(int n);
      for (int k = 0; k < n; k++) begin
        fh_frame f;
        fh_plan  p;
        int      nb;
        f = event_frame();
        nb = (f.bytes.size() + 7) / 8;
        p = new();
        case ($urandom_range(0, 3))
          0: ;
          1: push_simple(OP_CUT, 0, 1'($urandom_range(0, 1)));
          default: begin
            if (nb >= 2) begin
              p.kind = END_CUT;
              p.end_after = $urandom_range(1, nb - 1);
              p.cut_user = 1'($urandom_range(0, 1));
            end
          end
        endcase
        push_frame(f, p);
      end
    endfunction

    function void run_sof_inside(int n);
      bit cut_open;
      cut_open = 1'b0;
      for (int k = 0; k < n; k++) begin
        fh_frame f;
        fh_plan  p;
        int      nb;
        f = event_frame();
        // a one-beat frame whose sof cuts the open one
        if (cut_open && $urandom_range(0, 2) == 0) one_beat(f);
        nb = (f.bytes.size() + 7) / 8;
        p = new();
        // the frame after the last one abandoned brings its sof
        cut_open = 1'b0;
        if (nb >= 2 && k < n - 1 && $urandom_range(0, 1)) begin
          p.kind = END_SOF;
          p.end_after = $urandom_range(1, nb - 1);
          cut_open = 1'b1;
        end
        push_frame(f, p);
      end
    endfunction

    // Flushes between frames, before a frame's header is complete, and after its verdict
    function void run_flush(int n);
      for (int k = 0; k < n; k++) begin
        fh_frame f;
        fh_plan  p;
        int      nb;
        f = event_frame();
        nb = (f.bytes.size() + 7) / 8;
        p = new();
        case ($urandom_range(0, 3))
          0: push_simple(OP_FLUSH, 0, 1'b0);
          1: begin
            if (nb >= 2) begin
              p.kind = END_FLUSH;
              p.end_after = $urandom_range(1, (nb - 1 < 2) ? nb - 1 : 2);
            end
          end
          default: begin
            fh_expect x;
            x = predict(f, pcfg, END_NORMAL, 0, 1'b0);
            if (pcfg.enable && x.query == Q_REQUIRED && nb >= 6) begin
              p.kind = END_FLUSH;
              p.end_after = $urandom_range(5, nb - 1);
              p.flush_late = 1'b1;
            end
          end
        endcase
        push_frame(f, p);
      end
    endfunction

    function void run_disable(int n);
      fh_cfg_t c;
      for (int k = 0; k < n; k++) begin
        fh_frame f;
        fh_plan  p;
        int      nb;
        c = pcfg;
        case ($urandom_range(0, 3))
          0: c.enable = !pcfg.enable;
          1: c.enable = 1'b1;
          default: ;
        endcase
        set_cfg(c);
        f = event_frame();
        nb = (f.bytes.size() + 7) / 8;
        p = new();
        if (pcfg.enable && nb >= 2 && $urandom_range(0, 2) == 0) begin
          p.mid = MID_DISABLE;
          p.mid_after = $urandom_range(1, nb - 1);
        end
        push_frame(f, p);
      end
      c = pcfg;
      c.enable = 1'b1;
      set_cfg(c);
    endfunction

    // New settings in mid-frame: the frame keeps the ones of its first beat
    function void run_settings(int n);
      for (int k = 0; k < n; k++) begin
        fh_frame f;
        fh_plan  p;
        int      nb;
        f = event_frame();
        nb = (f.bytes.size() + 7) / 8;
        p = new();
        if (nb >= 2) begin
          p.mid_after = $urandom_range(1, nb - 1);
          if ($urandom_range(0, 2) == 0) begin
            p.mid = MID_EAXC;
            p.mid_stream = $urandom_range(0, N_STREAM - 1);
          end else begin
            p.mid = MID_CFG;
            p.mid_cfg = random_cfg();
          end
        end
        push_frame(f, p);
      end
    endfunction

    // SEQ_ID across streams, with entry writes and enable toggles between frames
    function void run_sequence(int n);
      for (int k = 0; k < n; k++) begin
        fault_e fault;
        case ($urandom_range(0, 9))
          0: push_simple(OP_EAXC, $urandom_range(0, N_STREAM - 1), 1'b0);
          1: begin
            fh_cfg_t c;
            c = pcfg;
            c.enable = 1'b0;
            set_cfg(c);
            c.enable = 1'b1;
            set_cfg(c);
          end
          default: ;
        endcase
        case ($urandom_range(0, 5))
          0: fault = F_SEQ_JUMP;
          1: fault = fault_e'($urandom_range(F_DIR, F_VFORMAT));
          2: fault = random_fault();
          default: fault = F_NONE;
        endcase
        set_cfg(cfg_for(fault, $urandom_range(0, 1)));
        send(new_frame(pcfg, fault));
      end
    endfunction

    // Error frame of the same size: a fault put into the bytes, so that the
    // model alone gives its outcome
    function void rate_fault(fh_frame f);
      int e_off;
      int q;
      e_off = rate_tagged ? 18 : 14;
      q = e_off + 12 + int'(SECTION_HDR_BYTES) + (pcfg.comp_hdr ? int'(COMP_HDR_BYTES) : 0);
      case ($urandom_range(0, 7))
        0: begin
          f.fault = F_USER;
          f.user = 1'b1;
        end
        1: begin
          f.fault = F_SEC_EXP;
          f.verdict = VERDICT_ON_TIME;
          f.bytes[q][3:0] = 4'($urandom_range(BFP_EXP_MAX + 1, 15));
        end
        2: begin
          f.fault = F_SEC_RB;
          f.verdict = VERDICT_ON_TIME;
          f.bytes[e_off+13] = f.bytes[e_off+13] | 8'h08;
        end
        3: begin
          f.fault = F_LATE;
          f.verdict = VERDICT_LATE;
        end
        4: begin
          f.fault = F_SEQ_JUMP;
          f.bytes[e_off+6] = f.bytes[e_off+6] + 8'($urandom_range(1, 255));
        end
        5: begin
          int p;
          f.fault = F_LEN_LONG;
          p = word_at(f.bytes, e_off + 2) + $urandom_range(1, 8);
          f.bytes[e_off+2] = 8'(p >> 8);
          f.bytes[e_off+3] = 8'(p);
        end
        6: begin
          bit [15:0] pc;
          int        tries;
          f.fault = F_EAXC_UNKNOWN;
          tries = 0;
          do begin
            pc = 16'($urandom());
            tries++;
          end while (match_stream(pcfg, pc) >= 0 && tries < 1000);
          if (match_stream(pcfg, pc) >= 0) n_bad++;
          f.bytes[e_off+4] = pc[15:8];
          f.bytes[e_off+5] = pc[7:0];
        end
        default: begin
          f.fault = F_EBIT;
          f.bytes[e_off+7] = f.bytes[e_off+7] & 8'h7F;
        end
      endcase
    endfunction

    // Minimum frames of rate_prb BFP PRBs in one section, for the scheduled
    // stream of the FIFO model
    function void run_rate(int n);
      fh_cfg_t c;
      c = pcfg;
      c.comp_width = UD_WIDTH_BFP;
      c.comp_meth = UD_METH_BFP;
      c.vlan_check = 1'b0;
      set_cfg(c);
      for (int k = 0; k < n; k++) begin
        fh_frame f;
        int      len;
        if (rate_prb == 1) begin
          f = new_frame(pcfg, F_PAD60);
          len = int'(MIN_FRAME_BYTES);
        end else begin
          f = new_frame(pcfg, F_NONE);
          f.vlan_tagged = rate_tagged;
          f.n_trail = 0;
          if (f.n_rb < rate_prb) f.n_rb = rate_prb;
          f.sec = {};
          f.sec.push_back(new_section(pcfg, f.n_rb, $urandom_range(0, f.n_rb - rate_prb), rate_prb, 1'b1));
          build(f);
          len = (rate_tagged ? 18 : 14) + 12 + int'(SECTION_HDR_BYTES) + (pcfg.comp_hdr ? int'(COMP_HDR_BYTES) : 0) +
              rate_prb * int'(PRB_BYTES_BFP);
        end
        if (f.bytes.size() != len) n_bad++;
        if (rate_mix) begin
          if (k % 2 == 0) rate_fault(f);
          else f.verdict = VERDICT_ON_TIME;
        end
        if (stall_every > 0) begin
          case (k % stall_every)
            0: f.resp_extra = stall_cyc;
            1: f.sink_stall = 1'b1;
            2: begin
              f.resp_extra = stall_cyc;
              f.sink_stall = 1'b1;
            end
            default: ;
          endcase
        end
        rate_frames.push_back(f);
      end
    endfunction

    // Minimum frames back to back, with a longer one every eighth, and no idle cycle
    function void run_btb(int n);
      fh_cfg_t c;
      c = pcfg;
      c.comp_width = UD_WIDTH_BFP;
      c.comp_meth = UD_METH_BFP;
      c.vlan_check = 1'b0;
      set_cfg(c);
      push_knobs(0, 100, 1'b1);
      for (int k = 0; k < n; k++) begin
        fh_frame f;
        f = new_frame(pcfg, (k % 8 == 7) ? F_NONE : F_PAD60);
        if (f.fault == F_PAD60 && f.bytes.size() != MIN_FRAME_BYTES) n_bad++;
        send(f);
      end
      push_knobs(idle_pct, ready_pct, 1'b0);
    endfunction
  endclass

  fh_stim stim = new();
  bit     exec_busy = 1'b0;

  task automatic executor();
    forever begin
      fh_op op;
      while (stim.ops.size() == 0) begin
        @(negedge clk);
        if (!rate_on) in_valid = 1'b0;
      end
      op = stim.ops.pop_front();
      exec_busy = 1'b1;
      if (op.kind == OP_FRAME) begin
        drive_frame(op.frame, op.plan);
      end else if (op.kind == OP_CUT) begin
        lone_cut(op.user);
      end else begin
        @(negedge clk);
        in_valid = 1'b0;
        wait_quiet();
        case (op.kind)
          OP_CFG: apply_cfg(op.cfg);
          OP_FLUSH: begin
            flush = 1'b1;
            @(negedge clk);
            flush = 1'b0;
          end
          OP_EAXC: begin
            eaxc_wr[op.stream] = 1'b1;
            seq_has[op.stream] = 1'b0;
            @(negedge clk);
            eaxc_wr = '0;
          end
          OP_KNOBS: begin
            idle_pct = op.idle;
            ready_pct = op.ready;
            throughput_check = op.throughput;
          end
          default: ;
        endcase
      end
      exec_busy = 1'b0;
    end
  endtask

  // ASSERTIONS
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    hdr_valid && !hdr_res_valid |=> hdr_valid && $stable(hdr))
  else fail("o_hdr dropped or changed before its verdict");

  a_prb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    prb_valid && !prb_ready |=> prb_valid && $stable(prb))
  else fail("o_prb dropped or changed while held");

  a_prb_rb :
  assert property (@(posedge clk) disable iff (!rst_n)
    prb_valid && prb.kind == PRB_ITEM_PRB |-> prb.rb < MAX_RB)
  else fail("PRB item past the grid");

  a_bfp_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
    prb_valid && prb.kind == PRB_ITEM_PRB && prb.bfp |-> prb.data[8*PRB_DATA_BYTES-1:8*(PRB_BYTES_BFP-1)] == '0)
  else fail("unused bytes of a BFP PRB item not 0");

  // outputs are low from the second edge of the reset on
  int reset_edges = 0;

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_edges >= 2 |-> !hdr_valid && !prb_valid && evt == '0)
  else fail("outputs active in reset");

  a_evt_sym :
  assert property (@(posedge clk) disable iff (!rst_n)
    !evt[FH_CNT_ON_TIME] && !evt[FH_CNT_DUPLICATE] && !evt[FH_CNT_MISSING])
  else fail("counter of tba_fh_sym pulsed by the parser");

  // MAIN
  initial begin
    int n_run;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mix";
    if (!$value$plusargs("frames=%d", n_run)) n_run = 200;
    void'($value$plusargs("max_prb=%d", stim.max_prb));
    void'($value$plusargs("idle_pct=%d", idle_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("resp_min=%d", resp_min));
    void'($value$plusargs("resp_max=%d", resp_max));
    void'($value$plusargs("end_lag=%d", end_lag));
    void'($value$plusargs("rate_prb=%d", rate_prb));
    void'($value$plusargs("stall_every=%d", stall_every));
    void'($value$plusargs("stall_cyc=%d", stall_cyc));
    rate_mix = $test$plusargs("rate_mix");
    rate_service = $test$plusargs("rate_service");
    rate_tagged = $test$plusargs("rate_tagged");
    void'($value$plusargs("verdict_pct=%d", stim.verdict_pct));
    end_first = 1'b1;
    cfg = stim.random_cfg();
    for (int s = 0; s < N_STREAM; s++) stim.tx_seq[s] = 8'($urandom());

    stim.pcfg = cfg;
    case (test_name)
      "fields_eth": stim.run_faults('{F_NONE, F_MAC, F_VLAN_ID, F_VLAN_UNTAGGED, F_VLAN_TAGGED, F_ETYPE, F_ETYPE_TAG2}, n_run);
      "fields_ecpri": stim.run_faults('{F_REVISION, F_CBIT, F_MSGTYPE, F_RSV_BITS, F_EBIT, F_SUBSEQ, F_SEQ_JUMP}, n_run);
      "fields_len":
      stim.run_faults('{F_P_SMALL, F_LEN_LONG, F_LEN_SHORT, F_PAD60, F_PAD_BAD, F_PAD_SHORT, F_HUGE, F_TINY, F_HDR_ONLY},
                      n_run);
      "fields_eaxc": stim.run_faults('{F_EAXC_UNKNOWN, F_EAXC_INVALID, F_EAXC_LOWEST, F_EAXC_MASKED}, n_run);
      "fields_app": stim.run_faults('{F_DIR, F_PVER, F_FILT, F_SUBFRAME, F_SLOT, F_SYMBOL, F_NOT_TX, F_EARLY, F_LATE, F_VFORMAT}, n_run);
      "fields_sect":
      stim.run_faults('{F_SEC_RB, F_SEC_SYMINC, F_SEC_START, F_SEC_START_NRB, F_SEC_COUNT, F_SEC_NUM0, F_SEC_WIDTH, F_SEC_METH,
                   F_SEC_REG, F_SEC_EXP, F_SEC_16, F_SEC_PAST, F_SEC_HDR_PAST, F_SEC_TRAIL}, n_run);
      "fields_beat": stim.run_faults('{F_USER, F_KEEP_MID, F_KEEP_LAST}, n_run);
      "mix": stim.run_mix(n_run);
      "cut": stim.run_cut(n_run);
      "sof_inside": stim.run_sof_inside(n_run);
      "flush": stim.run_flush(n_run);
      "disable": stim.run_disable(n_run);
      "settings": stim.run_settings(n_run);
      "sequence": stim.run_sequence(n_run);
      "btb": stim.run_btb(n_run);
      "rate": stim.run_rate(n_run);
      "long": begin
        for (int k = 0; k < n_run; k += 20) begin
          case ($urandom_range(0, 6))
            0: stim.run_cut(20);
            1: stim.run_sof_inside(20);
            2: stim.run_flush(20);
            3: stim.run_disable(20);
            4: stim.run_settings(20);
            5: stim.run_sequence(20);
            default: stim.run_mix(20);
          endcase
        end
      end
      default: $fatal(1, "tb_fh_parse: unknown test %s", test_name);
    endcase

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    fork
      responder();
      sink();
      executor();
    join_none
    while (stim.ops.size() > 0 || exec_busy) @(negedge clk);
    if (test_name == "rate") begin
      rate_drive();
      $display("tb_fh_parse: stream FIFO peak %0d entries", fifo_peak);
      if (sof_taken > 1) begin
        real per_frame;
        real line;
        per_frame = real'(sof_last - sof_first) / real'(sof_taken - 1);
        line = real'(line_sum) / 10.0 / real'(rate_frames.size());
        $display("tb_fh_parse: %0d frames, %0.2f core cycles per frame from start to start, %0.2f on the line",
                 sof_taken, per_frame, line);
        // the core side must take frames as fast as the line brings them
        if (rate_service && per_frame > line)
          fail($sformatf("core side takes %0.2f cycles per frame, the line brings one every %0.2f", per_frame, line));
      end
    end

    @(negedge clk);
    in_valid = 1'b0;
    ready_pct = 100;
    wait_quiet();
    foreach (recs[k]) begin
      fh_rec r;
      r = recs[k];
      if (!resolved(r)) begin
        fail($sformatf("frame %0d left open: query %s queried %0d answered %0d, END %0d, %s seen %0d, sequence %0d seen %0d",
                       r.id, r.x.query.name(), r.queried, r.answered, r.end_seen, cnt_name(r.x.outcome),
                       r.outcome_seen, r.seq_err, r.seq_seen));
      end
    end
    if (rx_pulses != rx_sof) fail($sformatf("FH_RECEIVED %0d for %0d frame starts", rx_pulses, rx_sof));
    if (busy) fail("o_busy with nothing in flight");
    $display("tb_fh_parse: %s, %0d frames, %0d queries, %0d PRB items, %0d END items, largest stall %0d", test_name, rx_sof,
             n_queries, n_items, n_ends, max_stall);
    for (int c = 0; c < N_FH_CNT; c++) begin
      if (outcome_hist[c] > 0) $display("tb_fh_parse: %s %0d", cnt_name(c), outcome_hist[c]);
    end
    for (int k = 0; k < F_COUNT; k++) begin
      fault_e fault;
      fault = fault_e'(k);
      if (fault_sent[k] > 0) $display("tb_fh_parse: frames with %s: %0d", fault.name(), fault_sent[k]);
    end
    if (rx_sof == 0) fail("no frame sent");
    if (stim.n_bad > 0) fail($sformatf("testbench: %0d frames not built as asked", stim.n_bad));
    if (n_errors == 0) $display("RESULT: PASS");
    else $fatal(1, "tb_fh_parse: %0d errors", n_errors);
    $finish;
  end

endmodule
