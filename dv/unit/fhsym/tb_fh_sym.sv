`timescale 1ns / 1ps

module tb_fh_sym;
  import tba_pkg::*;
  import tba_fh_pkg::*;

  localparam int MAX_SYM = 512;
  localparam int MAX_FRAME = 8192;
  localparam int NONE = -1;
  localparam longint NEVER = -1;
  localparam int QUIET = 8;           // cycles kept free of other events around a query or claim
  localparam int REPORT_SLACK = 12;   // latest report after its cause, cycles
  localparam int EVT_LAG = 16;        // latest counter event after its cause, cycles
  localparam int HDR_ANSWER = 4;

  // SETTINGS (plusargs)
  int unsigned n_sym_run;     // transmitted symbols per carrier
  int unsigned car_offset;    // carrier 1 start after carrier 0, cycles
  int unsigned ext_cp1;       // carrier 1 in extended CP
  int unsigned nrb1;          // carrier 1's RB count, above 100 for the whole-grid rule
  int unsigned start_sf;      // first subframe, of SFN 255 so that frameId wraps
  int unsigned start_sym;
  int unsigned full_pct;      // stream symbols sent whole
  int unsigned part_pct;      // stream symbols sent in part (the rest are not sent)
  int unsigned early_pct;     // extra frames sent early
  int unsigned late_pct;      // extra frames sent late
  int unsigned dup_pct;       // duplicate PRBs
  int unsigned bad_pct;       // frames ending with good 0
  int unsigned sealcut_pct;   // frames cut by their seal
  int unsigned stray_n;       // not-transmitted and format tags per symbol
  int unsigned zero_case;     // job zeros in place of slot frees, and stray job zeros
  int unsigned flush_case;
  int unsigned disable_case;  // carrier 1 disabled in the frame bank part way
  int unsigned dwpts_cfg;     // special subframe configuration
  int unsigned claim_gap;     // largest spacing of PRB claims

  // CLOCK, RESET AND OUTPUT TIME
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  cyc_t out_time;
  longint cyc = 0;
  cyc_t base_time;

  always #1 i_clk = ~i_clk;

  // DUT PORTS
  logic                            i_flush = 1'b0;
  cfg_t                            cfg;
  logic                            i_sym_valid = 1'b0;
  dma_sym_t                        i_sym = '0;
  logic                            o_sym_ready;
  logic                            o_desc_res_valid;
  desc_res_t                       o_desc_res;
  logic                            o_grid_done_valid;
  job_id_t                         o_grid_done;
  logic                            o_grid_err_valid;
  job_id_t                         o_grid_err;
  logic                            i_job_zero_valid = 1'b0;
  job_zero_t                       i_job_zero = '0;
  logic [N_STREAM-1:0]             i_slot_free = '0;
  logic [N_STREAM-1:0][MAX_RB-1:0] o_rb_written;
  logic                            i_hdr_valid = 1'b0;
  fh_hdr_t                         i_hdr = '0;
  logic                            o_hdr_res_valid;
  fh_hdr_res_t                     o_hdr_res;
  logic                            i_claim_valid = 1'b0;
  fh_claim_t                       i_claim = '0;
  logic                            o_claim_ready;
  logic                            o_claim_write;
  logic                            i_prb_pend = 1'b0;
  fh_evt_t                         o_evt;
  logic                            o_busy;

  tba_fh_sym dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_time       (out_time),
      .i_flush          (i_flush),
      .i_cfg            (cfg),
      .i_sym_valid      (i_sym_valid),
      .i_sym            (i_sym),
      .o_sym_ready      (o_sym_ready),
      .o_desc_res_valid (o_desc_res_valid),
      .o_desc_res       (o_desc_res),
      .o_grid_done_valid(o_grid_done_valid),
      .o_grid_done      (o_grid_done),
      .o_grid_err_valid (o_grid_err_valid),
      .o_grid_err       (o_grid_err),
      .i_job_zero_valid (i_job_zero_valid),
      .i_job_zero       (i_job_zero),
      .i_slot_free      (i_slot_free),
      .o_rb_written     (o_rb_written),
      .i_hdr_valid      (i_hdr_valid),
      .i_hdr            (i_hdr),
      .o_hdr_res_valid  (o_hdr_res_valid),
      .o_hdr_res        (o_hdr_res),
      .i_claim_valid    (i_claim_valid),
      .i_claim          (i_claim),
      .o_claim_ready    (o_claim_ready),
      .o_claim_write    (o_claim_write),
      .i_prb_pend       (i_prb_pend),
      .o_evt            (o_evt),
      .o_busy           (o_busy)
  );

  initial begin
    if (!$value$plusargs("SYMS=%d", n_sym_run)) n_sym_run = 8;
    if (!$value$plusargs("OFFSET=%d", car_offset)) car_offset = 3000;
    if (!$value$plusargs("EXT=%d", ext_cp1)) ext_cp1 = 0;
    if (!$value$plusargs("NRB1=%d", nrb1)) nrb1 = 50;
    if (!$value$plusargs("START_SF=%d", start_sf)) start_sf = 9;
    if (!$value$plusargs("START_SYM=%d", start_sym)) start_sym = 9;
    if (!$value$plusargs("FULL=%d", full_pct)) full_pct = 60;
    if (!$value$plusargs("PART=%d", part_pct)) part_pct = 30;
    if (!$value$plusargs("EARLY=%d", early_pct)) early_pct = 0;
    if (!$value$plusargs("LATE=%d", late_pct)) late_pct = 0;
    if (!$value$plusargs("DUP=%d", dup_pct)) dup_pct = 0;
    if (!$value$plusargs("BAD=%d", bad_pct)) bad_pct = 0;
    if (!$value$plusargs("SEALCUT=%d", sealcut_pct)) sealcut_pct = 0;
    if (!$value$plusargs("STRAY=%d", stray_n)) stray_n = 0;
    if (!$value$plusargs("ZERO=%d", zero_case)) zero_case = 0;
    if (!$value$plusargs("FLUSH=%d", flush_case)) flush_case = 0;
    if (!$value$plusargs("DISABLE=%d", disable_case)) disable_case = 0;
    if (!$value$plusargs("DWPTS=%d", dwpts_cfg)) dwpts_cfg = 4;
    if (!$value$plusargs("CLAIM_GAP=%d", claim_gap)) claim_gap = 3;
  end

  int n_errors = 0;

  function automatic void fail(string msg);
    n_errors++;
    $error("[%0d] %s", cyc, msg);
  endfunction

  function automatic longint cyc_at(cyc_t t);
    return cyc + longint'($signed(t - out_time));
  endfunction

  // FRAME BANK
  // DwPTS in Ts of the special subframe configurations, normal and extended CP
  localparam int DWPTS_NORM[10] = '{6592, 19760, 21952, 24144, 26336, 6592, 19760, 21952, 24144, 13168};
  localparam int DWPTS_EXT[10] = '{7680, 20480, 23040, 25600, 7680, 20480, 23040, 12800, 0, 0};

  function automatic cfg_t make_cfg();
    cfg_t c;
    c = '0;
    // D S U U D D S U D D
    c.tdd_pattern = {SF_DL, SF_DL, SF_UL, SF_SPECIAL, SF_DL, SF_DL, SF_UL, SF_UL, SF_SPECIAL, SF_DL};
    c.dwpts_norm = 15'(DWPTS_NORM[dwpts_cfg % 10]);
    c.dwpts_ext = 15'(DWPTS_EXT[dwpts_cfg % 10]);
    c.car_en = 2'b11;
    c.n_rb[0] = 7'd100;
    c.n_rb[1] = 7'(nrb1);
    c.cp_ext_mask[0] = '0;
    c.cp_ext_mask[1] = ext_cp1 != 0 ? '1 : 10'b00_0000_0010;
    return c;
  endfunction

  function automatic int sym_per_sf(int car, int sf);
    return cfg.cp_ext_mask[car][sf] ? SYM_PER_SF_EXT : SYM_PER_SF_NORM;
  endfunction

  function automatic int sym_start_ts(bit ext, int k);
    if (ext) return 2560 * k;
    return (k == 0) ? 0 : 2192 * k + ((k >= 8) ? 32 : 16);
  endfunction

  function automatic int sym_len_ts(bit ext, int k);
    if (ext) return NFFT + CP_EXT;
    return NFFT + ((k % 7) == 0 ? CP_NORM_FIRST : CP_NORM);
  endfunction

  function automatic bit tag_tx(cfg_t c, int car, fh_tag_t tag);
    bit ext;
    ext = c.cp_ext_mask[car][tag.subframe];
    if (!c.car_en[car]) return 0;
    case (sf_type_e'(c.tdd_pattern[tag.subframe]))
      SF_DL: return 1;
      SF_SPECIAL: return sym_start_ts(ext, int'(tag.symbol)) < int'(ext ? c.dwpts_ext : c.dwpts_norm);
      default: return 0;
    endcase
  endfunction

  // SYMBOLS OF THE SCHEDULER MODEL
  int      n_sym = 0;
  int      s_car[MAX_SYM];
  int      s_seq[MAX_SYM];
  int      s_sfn[MAX_SYM];
  fh_tag_t s_tag[MAX_SYM];
  bit      s_ext[MAX_SYM];
  int      s_nrb[MAX_SYM];
  longint  s_tc[MAX_SYM];          // cycle of T
  bit      s_sent[MAX_SYM];        // taken by the DUT
  bit      s_desc[MAX_SYM];
  bit      s_sealed[MAX_SYM];
  bit      s_dead[MAX_SYM];        // flushed or never sent
  int      s_rep[MAX_SYM][N_ANT];  // 0 to do, 1 done, 2 error
  int      open_q[N_CAR][$];
  int      newest[N_CAR];
  int      sched_q[$];             // symbols to send, in record order
  int      next_seq[N_CAR];

  function automatic cyc_t t_of(int sym);
    return base_time + cyc_t'(s_tc[sym]);
  endfunction

  function automatic void build_symbols();
    for (int car = 0; car < N_CAR; car++) begin
      int sf;
      int k;
      int sfn;
      int count;
      longint tc;
      sfn = 255;
      sf = int'(start_sf);
      k = int'(start_sym);
      count = 0;
      tc = LOOKAHEAD + 2000 + (car == 1 ? longint'(car_offset) : 0);
      while (count < int'(n_sym_run) && n_sym < MAX_SYM) begin
        if (k >= sym_per_sf(car, sf)) begin
          k = 0;
          sf = sf + 1;
          if (sf == N_SUBFRAME) begin
            sf = 0;
            sfn = (sfn + 1) % 1024;
          end
        end else begin
          fh_tag_t tag;
          bit ext;
          ext = cfg.cp_ext_mask[car][sf];
          tag.frame_id = 8'(sfn);
          tag.subframe = 4'(sf);
          tag.symbol = 6'(k);
          if (tag_tx(cfg, car, tag)) begin
            int sym;
            sym = n_sym;
            n_sym = n_sym + 1;
            s_car[sym] = car;
            s_sfn[sym] = sfn;
            s_tag[sym] = tag;
            s_ext[sym] = ext;
            s_nrb[sym] = int'(cfg.n_rb[car]);
            s_tc[sym] = tc;
            s_seq[sym] = NONE;
            count = count + 1;
          end
          tc += CYC_PER_TS * sym_len_ts(ext, k);
          k = k + 1;
        end
      end
    end
    // record order
    for (int i = 0; i < n_sym; i++) begin
      int at;
      at = sched_q.size();
      while (at > 0 && s_tc[sched_q[at - 1]] * 2 + s_car[sched_q[at - 1]] > s_tc[i] * 2 + s_car[i]) at = at - 1;
      sched_q.insert(at, i);
    end
  endfunction

  // SLOTS, MASKS AND THE REFERENCE MODEL
  typedef enum int {
    SLOT_FREE  = 0,
    SLOT_BOUND = 1,
    SLOT_WAIT  = 2
  } slot_e;

  slot_e             slot_st[N_STREAM];
  int                slot_sym[N_STREAM];
  logic [MAX_RB-1:0] wr[N_STREAM];
  logic [MAX_RB-1:0] pd[N_STREAM];
  logic [MAX_RB-1:0] wr_prev[N_STREAM];
  longint            wr_change[N_STREAM];
  bit                grid_held[N_STREAM];  // grid done reported, slot not yet free
  longint            free_at[N_STREAM];    // TB slot free or job zero, NEVER if none
  bit                free_zero[N_STREAM];  // that event is a job zero
  int                free_sym[N_STREAM];

  function automatic int ant_of(int stream);
    return stream / 2;
  endfunction

  function automatic void set_wr(int s, logic [MAX_RB-1:0] value);
    if (value != wr[s]) begin
      wr_prev[s] = wr[s];
      wr_change[s] = cyc;
      wr[s] = value;
    end
  endfunction

  function automatic int oldest_todo(int s);
    int car;
    car = s % 2;
    for (int i = 0; i < open_q[car].size(); i++) begin
      int sym;
      sym = open_q[car][i];
      if (s_rep[sym][ant_of(s)] == 0) return sym;
    end
    return NONE;
  endfunction

  function automatic void rebind(int s);
    if (slot_st[s] != SLOT_FREE) return;
    slot_sym[s] = oldest_todo(s);
    if (slot_sym[s] != NONE) slot_st[s] = SLOT_BOUND;
  endfunction

  function automatic void close_done(int car);
    while (open_q[car].size() > 0) begin
      int sym;
      bit all;
      sym = open_q[car][0];
      all = 1;
      for (int a = 0; a < N_ANT; a++) if (s_rep[sym][a] == 0) all = 0;
      if (!all) break;
      void'(open_q[car].pop_front());
    end
  endfunction

  // tag a ahead of tag b
  function automatic bit ahead(fh_tag_t a, fh_tag_t b);
    logic [7:0] d;
    d = a.frame_id - b.frame_id;
    if (d >= 1 && d <= 127) return 1;
    if (d != 0) return 0;
    return {a.subframe, a.symbol} > {b.subframe, b.symbol};
  endfunction

  function automatic fh_verdict_e verdict(int s, fh_tag_t tag, output int bound);
    int car;
    int ref_sym;
    bit open_tag;
    car = s % 2;
    bound = NONE;
    // a tag of an open symbol is judged as that symbol, whatever the bank in force says
    open_tag = 0;
    foreach (open_q[car][i]) if (s_tag[open_q[car][i]] == tag) open_tag = 1;
    if (!open_tag) begin
      if (cfg.cp_ext_mask[car][tag.subframe] && tag.symbol >= 12) return VERDICT_FORMAT;
      if (!tag_tx(cfg, car, tag)) return VERDICT_NOT_TX;
    end
    if (slot_st[s] == SLOT_BOUND) ref_sym = slot_sym[s];
    else ref_sym = oldest_todo(s);
    if (ref_sym == NONE) ref_sym = newest[car];
    if (ref_sym == NONE) return VERDICT_EARLY;
    if (tag == s_tag[ref_sym]) begin
      if (s_sealed[ref_sym] || s_rep[ref_sym][ant_of(s)] != 0) return VERDICT_LATE;
      if (!(slot_st[s] == SLOT_BOUND && slot_sym[s] == ref_sym)) return VERDICT_EARLY;
      bound = ref_sym;
      return VERDICT_ON_TIME;
    end
    if (ahead(tag, s_tag[ref_sym])) return VERDICT_EARLY;
    return VERDICT_LATE;
  endfunction

  // EXPECTED REPORTS
  typedef struct {
    int     sym;
    int     stream;
    bit     err;
    longint first;
    longint last;
  } report_t;
  report_t rep_q[$];

  // counters: expected increments with their cycle
  longint cnt_model[N_FH_CNT];
  longint cnt_dut[N_FH_CNT];
  longint cnt_when[N_FH_CNT][$];

  function automatic void count(fh_cnt_e k, longint when);
    cnt_model[k]++;
    cnt_when[k].push_back(when);
  endfunction

  // PRB unit's write pending
  longint pend_until = 0;
  longint pend_stream[N_STREAM];  // pend_until of the stream's last grant

  function automatic longint pend_low_from(longint t);
    return (pend_until >= t) ? pend_until + 1 : t;
  endfunction

  function automatic void expect_report(int sym, int s, bit err, longint from, longint to);
    report_t r;
    r.sym = sym;
    r.stream = s;
    r.err = err;
    r.first = from;
    r.last = to;
    rep_q.push_back(r);
    s_rep[sym][ant_of(s)] = err ? 2 : 1;
    if (err) count(FH_CNT_MISSING, from);
  endfunction

  function automatic void plan_free(int s, int sym);
    longint t;
    longint lo;
    // IFFT read: job taken by T - START_LEAD, up to 2048 cycles in the queue, 2048 bins
    lo = s_tc[sym] - START_LEAD;
    t = lo + longint'($urandom_range(0, 2048)) + NFFT + 2;
    if (t <= cyc + 20) t = cyc + 20;
    free_at[s] = t;
    free_sym[s] = sym;
    free_zero[s] = (zero_case != 0 && $urandom_range(0, 3) == 0);
    if (free_zero[s]) free_at[s] = lo + 1;
    if (free_at[s] <= cyc + 20) free_at[s] = cyc + 20;
  endfunction

  function automatic void grid_done_model(int s, int sym, longint from, longint to);
    expect_report(sym, s, 0, from, to);
    slot_st[s] = SLOT_WAIT;
    plan_free(s, sym);
    close_done(s % 2);
  endfunction

  function automatic void grid_err_model(int s, int sym, longint from, longint to);
    expect_report(sym, s, 1, from, to);
    if (slot_st[s] == SLOT_BOUND && slot_sym[s] == sym) begin
      slot_st[s] = SLOT_FREE;
      set_wr(s, '0);
      pd[s] = '0;
      rebind(s);
    end
    close_done(s % 2);
  endfunction

  function automatic void slot_freed(int s);
    slot_st[s] = SLOT_FREE;
    set_wr(s, '0);
    pd[s] = '0;
    grid_held[s] = 0;
    rebind(s);
  endfunction

  function automatic void seal(int sym);
    int car;
    longint from;
    car = s_car[sym];
    s_sealed[sym] = 1;
    from = pend_low_from(cyc + 1);
    for (int a = 0; a < N_ANT; a++) begin
      int s;
      s = 2 * a + car;
      if (s_rep[sym][a] != 0) continue;
      if (slot_st[s] == SLOT_BOUND && slot_sym[s] == sym && wr[s] != '0) grid_done_model(s, sym, from, from + REPORT_SLACK);
      else grid_err_model(s, sym, from, from + REPORT_SLACK);
    end
  endfunction

  function automatic bit complete(int s, int sym);
    // an RB count above the grid's 100 completes with the whole grid
    for (int rb = 0; rb < s_nrb[sym] && rb < MAX_RB; rb++) if (!wr[s][rb]) return 0;
    return 1;
  endfunction

  // FRAMES OF THE PARSER AND PRB UNIT MODEL
  int      n_frame = 0;
  longint  f_start[MAX_FRAME];
  int      f_stream[MAX_FRAME];
  fh_tag_t f_tag[MAX_FRAME];
  bit      f_good[MAX_FRAME];
  int      f_first[MAX_FRAME];
  int      f_len[MAX_FRAME];
  int      f_rbs[$];
  int      frame_q[$];

  function automatic void add_frame(longint start, int s, fh_tag_t tag, bit good, int rbs[$]);
    int f;
    if (n_frame >= MAX_FRAME) return;
    f = n_frame++;
    f_start[f] = start;
    f_stream[f] = s;
    f_tag[f] = tag;
    f_good[f] = good;
    f_first[f] = f_rbs.size();
    f_len[f] = rbs.size();
    foreach (rbs[i]) f_rbs.push_back(rbs[i]);
    begin
      int at;
      at = frame_q.size();
      while (at > 0 && f_start[frame_q[at - 1]] > start) at = at - 1;
      frame_q.insert(at, f);
    end
  endfunction

  function automatic void plan_frames();
    for (int sym = 0; sym < n_sym; sym++) begin
      for (int a = 0; a < N_ANT; a++) begin
        int s;
        int mode;
        int n_rb;
        int order[$];
        int n_frames;
        longint t_win;
        s = 2 * a + s_car[sym];
        n_rb = (s_nrb[sym] > MAX_RB) ? MAX_RB : s_nrb[sym];
        mode = $urandom_range(0, 99);
        for (int rb = 0; rb < n_rb; rb++) order.push_back(rb);
        order.shuffle();
        if (mode < int'(full_pct)) begin
        end else if (mode < int'(full_pct + part_pct)) begin
          int keep;
          keep = $urandom_range(1, n_rb - 1);
          while (order.size() > keep) void'(order.pop_back());
        end else begin
          order.delete();
        end
        if (order.size() > 0 && $urandom_range(0, 99) < int'(dup_pct)) begin
          // repeats inside a frame and across frames
          for (int d = 0; d < 3; d++) order.insert($urandom_range(0, order.size()), order[$urandom_range(0, order.size() - 1)]);
        end
        n_frames = (order.size() == 0) ? 0 : $urandom_range(1, 3);
        t_win = s_tc[sym] - SEAL_LEAD - 2000 - longint'($urandom_range(0, 9000));
        for (int i = 0; i < n_frames; i++) begin
          int part[$];
          int lo;
          int hi;
          bit good;
          lo = i * order.size() / n_frames;
          hi = (i + 1) * order.size() / n_frames;
          for (int j = lo; j < hi; j++) part.push_back(order[j]);
          good = !($urandom_range(0, 99) < int'(bad_pct));
          add_frame(t_win + i * 400, s, s_tag[sym], good, part);
          if ($urandom_range(0, 99) < int'(dup_pct)) add_frame(t_win + i * 400 + 200, s, s_tag[sym], 1, part);
        end
        // a frame still arriving at the seal
        if ($urandom_range(0, 99) < int'(sealcut_pct)) begin
          int part[$];
          for (int rb = 0; rb < n_rb; rb++) part.push_back(rb);
          part.shuffle();
          add_frame(s_tc[sym] - SEAL_LEAD - 60 - $urandom_range(0, 80), s, s_tag[sym], 1, part);
        end
        // early: right after the record, and before it
        if ($urandom_range(0, 99) < int'(early_pct)) begin
          int part[$];
          part.push_back($urandom_range(0, n_rb - 1));
          add_frame(s_tc[sym] - LOOKAHEAD + 50 + $urandom_range(0, 3000), s, s_tag[sym], 1, part);
          add_frame(s_tc[sym] - LOOKAHEAD - 100 - $urandom_range(0, 3000), s, s_tag[sym], 1, part);
        end
        // late: after the seal, and after the slot freed
        if ($urandom_range(0, 99) < int'(late_pct)) begin
          int part[$];
          part.push_back($urandom_range(0, n_rb - 1));
          add_frame(s_tc[sym] - SEAL_LEAD + 200 + $urandom_range(0, 3000), s, s_tag[sym], 1, part);
          add_frame(s_tc[sym] + 500 + $urandom_range(0, 3000), s, s_tag[sym], 1, part);
        end
        // tags that name no transmitted symbol or break the CP rule
        for (int i = 0; i < int'(stray_n); i++) begin
          fh_tag_t tag;
          int part[$];
          tag = s_tag[sym];
          tag.subframe = 4'($urandom_range(0, 9));
          tag.symbol = 6'($urandom_range(0, 13));
          part.push_back(0);
          add_frame(s_tc[sym] - SEAL_LEAD - 12000 - $urandom_range(0, 8000), s, tag, 1, part);
        end
      end
    end
  endfunction

  // STATE OF THE DRIVERS
  longint last_arrival[N_CAR];
  longint last_flush = -1000;
  longint flush_cyc = NEVER;
  longint disable_cyc = NEVER;
  bit     sched_hold = 0;
  longint end_cyc;


  // QUIET CHECK: a query or claim waits while an event of its carrier is near
  function automatic bit quiet(int car, int s, int margin);
    for (int sym = 0; sym < n_sym; sym++) begin
      longint seal_cyc;
      if (s_car[sym] != car || !s_sent[sym] || s_dead[sym]) continue;
      seal_cyc = cyc_at(t_of(sym) - cyc_t'(SEAL_LEAD));
      if (seal_cyc >= cyc - margin && seal_cyc <= cyc + margin) return 0;
    end
    for (int a = 0; a < N_ANT; a++) begin
      int st;
      st = 2 * a + car;
      if (free_at[st] != NEVER && free_at[st] >= cyc - margin && free_at[st] <= cyc + margin) return 0;
    end
    foreach (rep_q[i]) if (rep_q[i].stream % 2 == car) return 0;
    if (sched_q.size() > 0 && s_car[sched_q[0]] == car
        && cyc_at(t_of(sched_q[0]) - cyc_t'(LOOKAHEAD)) <= cyc + margin) return 0;
    if (i_sym_valid && i_sym.car == car[0]) return 0;
    if (cyc - last_arrival[car] <= margin) return 0;
    if (cyc - last_flush <= 4 * margin) return 0;
    return 1;
  endfunction

  // query side
  int     hdr_frame = NONE;
  longint hdr_since;
  longint end_taken_cyc = -1000;
  int     claim_q[$];              // answered frames
  fh_verdict_e f_verdict[MAX_FRAME];
  int     f_sym[MAX_FRAME];
  bit     end_pending = 0;         // an answered frame has not had its END taken

  // claim side
  int     cl_frame = NONE;
  int     cl_index = 0;
  bit     cl_active = 0;
  longint cl_since;
  int     cl_wait = 0;
  bit     cl_write_exp;
  bit     cl_end;

  // statistics
  int n_verdict[8];
  int n_granted = 0;
  int n_done = 0;
  int n_err = 0;
  int n_zero_sent = 0;
  int n_stray_zero = 0;

  // PER-CYCLE MODEL AND CHECKS
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      i_flush          <= 1'b0;
      i_sym_valid      <= 1'b0;
      i_job_zero_valid <= 1'b0;
      i_slot_free      <= '0;
      i_hdr_valid      <= 1'b0;
      i_claim_valid    <= 1'b0;
      i_prb_pend       <= 1'b0;
    end else begin
      // ---- observe cycle cyc ----
      // symbol taken
      if (i_sym_valid && o_sym_ready) begin
        int sym;
        sym = sched_q.pop_front();
        s_sent[sym] = 1;
        open_q[s_car[sym]].push_back(sym);
        newest[s_car[sym]] = sym;
        last_arrival[s_car[sym]] = cyc;
        for (int a = 0; a < N_ANT; a++) begin
          s_rep[sym][a] = 0;
          rebind(2 * a + s_car[sym]);
        end
      end

      // flush acted on in this cycle
      if (i_flush) begin
        for (int sym = 0; sym < n_sym; sym++) if (s_sent[sym]) s_dead[sym] = 1;
        for (int car = 0; car < N_CAR; car++) begin
          open_q[car].delete();
          newest[car] = NONE;
          next_seq[car] = 0;
        end
        for (int s = 0; s < N_STREAM; s++) begin
          slot_st[s] = SLOT_FREE;
          slot_sym[s] = NONE;
          set_wr(s, '0);
          pd[s] = '0;
          free_at[s] = NEVER;
          grid_held[s] = 0;
        end
        rep_q.delete();
        claim_q.delete();
        cl_active = 0;
        hdr_frame = NONE;
        end_pending = 0;
        last_flush = cyc;
        pend_until = 0;
        foreach (pend_stream[k]) pend_stream[k] = 0;
        sched_hold = 1;
        i_sym_valid <= 1'b0;
        foreach (sched_q[i]) s_seq[sched_q[i]] = NONE;
      end

      // descriptor answers
      if (o_desc_res_valid) begin
        int found;
        found = NONE;
        for (int sym = 0; sym < n_sym; sym++)
          if (s_sent[sym] && !s_dead[sym] && !s_desc[sym] && s_car[sym] == int'(o_desc_res.car) && s_seq[sym] == int'(o_desc_res.seq)) found = sym;
        if (found == NONE) begin
          if (cyc - last_flush > 2) fail($sformatf("descriptor answer for carrier %0d seq %0d with no symbol", o_desc_res.car, o_desc_res.seq));
        end else begin
          s_desc[found] = 1;
          if (!o_desc_res.ok || o_desc_res.first_rb != 0 || int'(o_desc_res.rb_cnt) != s_nrb[found])
            fail($sformatf("descriptor answer of symbol %0d: ok %0b first %0d count %0d", found, o_desc_res.ok, o_desc_res.first_rb, o_desc_res.rb_cnt));
          if (!time_before(out_time, t_of(found) - cyc_t'(GRID_LEAD))) fail($sformatf("descriptor answer of symbol %0d after its grid deadline", found));
        end
      end

      // grid reports
      for (int kind = 0; kind < 2; kind++) begin
        bit v;
        job_id_t id;
        v = kind == 0 ? o_grid_done_valid : o_grid_err_valid;
        id = kind == 0 ? o_grid_done : o_grid_err;
        if (v) begin
          int hit;
          hit = NONE;
          foreach (rep_q[i]) begin
            if (hit == NONE && rep_q[i].stream == int'(id.stream) && s_seq[rep_q[i].sym] == int'(id.seq)) hit = i;
          end
          if (hit == NONE) begin
            if (cyc - last_flush > 2) fail($sformatf("grid %s for stream %0d seq %0d not expected", kind == 0 ? "done" : "error", id.stream, id.seq));
          end else begin
            report_t r;
            r = rep_q[hit];
            rep_q.delete(hit);
            if (r.err != kind[0]) fail($sformatf("stream %0d symbol %0d reported %s, expected %s", r.stream, r.sym,
                                             kind == 0 ? "done" : "error", r.err ? "error" : "done"));
            if (cyc < r.first || cyc > r.last) fail($sformatf("stream %0d symbol %0d reported in cycle %0d, expected %0d to %0d", r.stream, r.sym, cyc, r.first, r.last));
            if (time_before(t_of(r.sym) - cyc_t'(GRID_LEAD), out_time)) fail($sformatf("stream %0d symbol %0d reported after its grid deadline", r.stream, r.sym));
            if (kind == 0) begin
              // the PRB unit may still write the beats of the last PRB behind an END
              if (pend_stream[r.stream] >= cyc)
                fail($sformatf("stream %0d symbol %0d: grid done while its PRB writes are pending", r.stream, r.sym));
              grid_held[r.stream] = 1;
              n_done++;
            end else begin
              n_err++;
            end
          end
        end
      end
      foreach (rep_q[i]) if (cyc > rep_q[i].last) begin
        fail($sformatf("stream %0d symbol %0d: no report by cycle %0d", rep_q[i].stream, rep_q[i].sym, rep_q[i].last));
        rep_q[i].last = longint'(1) << 60;
      end

      // seal of every symbol whose output time has come
      for (int sym = 0; sym < n_sym; sym++) begin
        if (s_sent[sym] && !s_dead[sym] && !s_sealed[sym] && out_time == t_of(sym) - cyc_t'(SEAL_LEAD)) seal(sym);
      end

      // slot frees and job zeros driven in this cycle
      if (i_job_zero_valid) begin
        int s;
        s = int'(i_job_zero.id.stream);
        if (free_at[s] == cyc && free_zero[s]) begin
          free_at[s] = NEVER;
          slot_freed(s);
        end
      end
      for (int s = 0; s < N_STREAM; s++) begin
        if (i_slot_free[s]) begin
          free_at[s] = NEVER;
          slot_freed(s);
        end
      end

      // query answers
      if (i_flush) begin
      end else if (o_hdr_res_valid) begin
        if (hdr_frame == NONE) begin
          if (cyc - last_flush > 2) fail("header answer with no query");
        end else begin
          int f;
          int bound;
          fh_verdict_e v;
          f = hdr_frame;
          v = verdict(f_stream[f], f_tag[f], bound);
          n_verdict[int'(o_hdr_res.verdict)]++;
          if (o_hdr_res.verdict != v)
            fail($sformatf("frame %0d stream %0d tag %0d/%0d/%0d: verdict %s, expected %s", f, f_stream[f], f_tag[f].frame_id,
                           f_tag[f].subframe, f_tag[f].symbol, o_hdr_res.verdict.name(), v.name()));
          if (v == VERDICT_ON_TIME && int'(o_hdr_res.n_rb) != s_nrb[bound])
            fail($sformatf("frame %0d: n_rb %0d, expected %0d", f, o_hdr_res.n_rb, s_nrb[bound]));
          if (cyc - hdr_since > HDR_ANSWER && cyc - end_taken_cyc > HDR_ANSWER)
            fail($sformatf("frame %0d answered %0d cycles after its query", f, cyc - hdr_since));
          if (end_pending) fail($sformatf("frame %0d answered before the END claim of the previous frame", f));
          f_verdict[f] = o_hdr_res.verdict;
          f_sym[f] = bound;
          claim_q.push_back(f);
          end_pending = 1;
          hdr_frame = NONE;
        end
      end else if (hdr_frame != NONE && cyc - hdr_since > HDR_ANSWER && cyc - end_taken_cyc > HDR_ANSWER && !end_pending) begin
        fail($sformatf("frame %0d: no answer %0d cycles after its query", hdr_frame, cyc - hdr_since));
        hdr_since = cyc;
      end

      // claims
      if (i_flush) begin
        cl_wait = 0;
      end else if (i_claim_valid && o_claim_ready) begin
        int f;
        int s;
        f = cl_frame;
        s = f_stream[f];
        if (i_claim.kind == PRB_ITEM_PRB) begin
          int rb;
          int sym;
          bit ok;
          bit dup;
          rb = int'(i_claim.rb);
          sym = f_sym[f];
          ok = f_verdict[f] == VERDICT_ON_TIME && sym != NONE && !s_dead[sym] && slot_st[s] == SLOT_BOUND && slot_sym[s] == sym
               && !s_sealed[sym] && s_rep[sym][ant_of(s)] == 0;
          dup = ok && (wr[s][rb] || pd[s][rb]);
          if (o_claim_write != (ok && !dup))
            fail($sformatf("frame %0d stream %0d RB %0d: grant %0b, expected %0b", f, s, rb, o_claim_write, ok && !dup));
          if (dup) count(FH_CNT_DUPLICATE, cyc);
          if (ok && !dup) begin
            pd[s][rb] = 1'b1;
            pend_until = cyc + 3 + $urandom_range(0, 3);
            pend_stream[s] = pend_until;
            n_granted++;
          end
          cl_index++;
        end else begin
          int sym;
          sym = f_sym[f];
          if (i_claim.good) begin
            if (sym == NONE || s_dead[sym]) begin
              fail($sformatf("frame %0d: good END without an on-time symbol", f));
            end else if (s_sealed[sym] || s_rep[sym][ant_of(s)] != 0) begin
              count(FH_CNT_LATE, cyc);
            end else begin
              set_wr(s, wr[s] | pd[s]);
              count(FH_CNT_ON_TIME, cyc);
              if (complete(s, sym)) grid_done_model(s, sym, cyc + 1, pend_low_from(cyc + 1) + REPORT_SLACK);
            end
          end
          pd[s] = '0;
          cl_active = 0;
          end_pending = 0;
          end_taken_cyc = cyc;
        end
        cl_wait = 0;
      end else if (i_claim_valid) begin
        cl_wait++;
        if (cl_wait > 2) begin
          fail($sformatf("claim of frame %0d (%s, RB %0d, pend %0b) not answered in 2 cycles", cl_frame, i_claim.kind.name(), i_claim.rb, i_prb_pend));
          cl_wait = 0;
        end
      end

      // events
      for (int k = 0; k < N_FH_CNT; k++) begin
        if (o_evt[k]) begin
          if (k != FH_CNT_ON_TIME && k != FH_CNT_LATE && k != FH_CNT_DUPLICATE && k != FH_CNT_MISSING)
            fail($sformatf("counter %0d counted by tba_fh_sym", k));
          cnt_dut[k]++;
        end
        while (cnt_when[k].size() > 0 && cnt_when[k][0] < cyc - EVT_LAG) void'(cnt_when[k].pop_front());
        if (cnt_dut[k] > cnt_model[k]) begin
          fail($sformatf("counter %0d: %0d events, model %0d", k, cnt_dut[k], cnt_model[k]));
          cnt_dut[k] = cnt_model[k];
        end
        if (cnt_dut[k] < cnt_model[k] - cnt_when[k].size()) begin
          fail($sformatf("counter %0d: %0d events, model %0d", k, cnt_dut[k], cnt_model[k]));
          cnt_dut[k] = cnt_model[k];
        end
      end

      // written masks
      for (int s = 0; s < N_STREAM; s++) begin
        if (o_rb_written[s] !== wr[s] && !(cyc - wr_change[s] <= 4 && o_rb_written[s] === wr_prev[s]))
          fail($sformatf("stream %0d written mask %025h, expected %025h", s, o_rb_written[s], wr[s]));
      end

      // ---- drive cycle cyc + 1 ----
      // scheduler: symbols at record time, a flush, the frame bank
      i_flush <= 1'b0;
      if (flush_cyc != NEVER && cyc + 1 == flush_cyc) begin
        i_flush <= 1'b1;
      end
      if (sched_hold && flush_cyc != NEVER && cyc > flush_cyc + 2000 && !o_busy) begin
        // records resume with the first symbol still ahead of its record time
        while (sched_q.size() > 0 && cyc_at(t_of(sched_q[0]) - cyc_t'(LOOKAHEAD)) < cyc + 100) begin
          s_dead[sched_q[0]] = 1;
          void'(sched_q.pop_front());
        end
        sched_hold = 0;
      end
      if (disable_cyc != NEVER && cyc + 1 == disable_cyc) cfg.car_en[1] <= 1'b0;
      if (!sched_hold && (!i_sym_valid || o_sym_ready)) begin
        i_sym_valid <= 1'b0;
        if (sched_q.size() > 0 && cyc_at(t_of(sched_q[0]) - cyc_t'(LOOKAHEAD)) <= cyc + 1) begin
          int sym;
          dma_sym_t d;
          sym = sched_q[0];
          if (s_seq[sym] == NONE) begin
            s_seq[sym] = next_seq[s_car[sym]];
            next_seq[s_car[sym]] = (next_seq[s_car[sym]] + 1) % N_SEQ;
          end
          d = '0;
          d.car = s_car[sym][0];
          d.seq = SEQ_W'(s_seq[sym]);
          d.sfn = 10'(s_sfn[sym]);
          d.subframe = s_tag[sym].subframe;
          d.symbol = 4'(s_tag[sym].symbol);
          d.cp_ext = s_ext[sym];
          d.n_rb = RB_W'(s_nrb[sym]);
          d.t_start = t_of(sym);
          i_sym_valid <= 1'b1;
          i_sym <= d;
        end
      end

      // IFFT and the rest of the scheduler: slot frees and job zeros
      i_slot_free <= '0;
      i_job_zero_valid <= 1'b0;
      for (int s = 0; s < N_STREAM; s++) begin
        if (free_at[s] == cyc + 1) begin
          if (free_zero[s]) begin
            job_zero_t z;
            z.id.stream = STREAM_W'(s);
            z.id.seq = SEQ_W'(s_seq[free_sym[s]]);
            z.reason = ZERO_START_LATE;
            i_job_zero_valid <= 1'b1;
            i_job_zero <= z;
            n_zero_sent++;
            // one job zero per cycle
            for (int o = s + 1; o < N_STREAM; o++) if (free_at[o] == cyc + 1 && free_zero[o]) free_at[o] = cyc + 2;
          end else begin
            i_slot_free[s] <= 1'b1;
          end
        end
      end
      // a zero for a job that holds no slot changes nothing
      if (zero_case != 0 && $urandom_range(0, 4999) == 0) begin
        bit busy_zero;
        busy_zero = 0;
        for (int s = 0; s < N_STREAM; s++) if (free_at[s] == cyc + 1 && free_zero[s]) busy_zero = 1;
        if (!busy_zero) begin
          int s;
          int seq;
          bit in_use;
          s = $urandom_range(0, N_STREAM - 1);
          seq = (next_seq[s % 2] + 2) % N_SEQ;
          in_use = 0;
          for (int i = 0; i < open_q[s % 2].size(); i++) if (s_seq[open_q[s % 2][i]] == seq) in_use = 1;
          foreach (rep_q[i]) if (rep_q[i].stream == s && s_seq[rep_q[i].sym] == seq) in_use = 1;
          if (slot_st[s] != SLOT_FREE && s_seq[slot_sym[s]] == seq) in_use = 1;
          if (free_at[s] != NEVER && s_seq[free_sym[s]] == seq) in_use = 1;
          if (!in_use) begin
            i_job_zero_valid <= 1'b1;
            i_job_zero <= '{id: '{stream: STREAM_W'(s), seq: SEQ_W'(seq)}, reason: ZERO_GRID_LATE};
            n_stray_zero++;
          end
        end
      end

      // parser: one query at a time, at most one frame ahead of the claims
      if (hdr_frame == NONE && !end_pending && claim_q.size() == 0 && frame_q.size() > 0 && f_start[frame_q[0]] <= cyc + 1) begin
        int f;
        f = frame_q[0];
        if (quiet(f_stream[f] % 2, f_stream[f], QUIET)) begin
          void'(frame_q.pop_front());
          hdr_frame = f;
          hdr_since = cyc + 1;
        end
      end
      i_hdr_valid <= (hdr_frame != NONE);
      if (hdr_frame != NONE) i_hdr <= '{stream: STREAM_W'(f_stream[hdr_frame]), tag: f_tag[hdr_frame]};

      // PRB unit: claims of the answered frame, the END once its writes are done
      if (!cl_active && claim_q.size() > 0) begin
        cl_frame = claim_q.pop_front();
        cl_active = 1;
        cl_index = 0;
        cl_since = cyc + 1 + $urandom_range(0, claim_gap);
      end
      if (i_claim_valid && !o_claim_ready) begin
        // held until answered
      end else begin
        i_claim_valid <= 1'b0;
        if (cl_active && cyc + 1 >= cl_since) begin
          int f;
          int s;
          f = cl_frame;
          s = f_stream[f];
          if (f_verdict[f] == VERDICT_ON_TIME && cl_index < f_len[f]) begin
            if (quiet_claim(s % 2)) begin
              i_claim_valid <= 1'b1;
              i_claim <= '{kind: PRB_ITEM_PRB, stream: STREAM_W'(s), rb: RB_W'(f_rbs[f_first[f] + cl_index]), good: 1'b0};
              cl_since = cyc + 2 + $urandom_range(0, claim_gap);
            end
          end else if ((pend_until < cyc + 1 || $urandom_range(0, 3) != 0) && !(i_claim_valid && o_claim_ready)) begin
            if (quiet_claim(s % 2)) begin
              i_claim_valid <= 1'b1;
              i_claim <= '{kind: PRB_ITEM_END, stream: STREAM_W'(s), rb: '0,
                           good: f_verdict[f] == VERDICT_ON_TIME && f_good[f]};
              cl_since = longint'(1) << 60;
            end
          end
        end
      end
      i_prb_pend <= (pend_until >= cyc + 1);
    end
    out_time <= out_time + 1;
    cyc = cyc + 1;
  end

  function automatic bit quiet_claim(int car);
    for (int sym = 0; sym < n_sym; sym++) begin
      longint seal_cyc;
      if (s_car[sym] != car || !s_sent[sym] || s_dead[sym]) continue;
      seal_cyc = cyc_at(t_of(sym) - cyc_t'(SEAL_LEAD));
      if (seal_cyc >= cyc - 4 && seal_cyc <= cyc + 4) return 0;
    end
    return 1;
  endfunction

  // MAIN
  initial begin
    #0;
    for (int s = 0; s < N_STREAM; s++) begin
      slot_st[s] = SLOT_FREE;
      slot_sym[s] = NONE;
      wr[s] = '0;
      pd[s] = '0;
      wr_prev[s] = '0;
      wr_change[s] = -100;
      free_at[s] = NEVER;
      grid_held[s] = 0;
    end
    for (int car = 0; car < N_CAR; car++) begin
      newest[car] = NONE;
      next_seq[car] = 0;
      last_arrival[car] = -1000;
    end
    for (int k = 0; k < N_FH_CNT; k++) begin
      cnt_model[k] = 0;
      cnt_dut[k] = 0;
    end
    cfg = make_cfg();
    // output time starts close to the 32-bit wrap so the run crosses it
    out_time = 32'hFFFF_FFFF - 32'd150000;
    base_time = out_time;
    build_symbols();
    plan_frames();
    begin
      longint last_t;
      last_t = 0;
      for (int sym = 0; sym < n_sym; sym++) if (s_tc[sym] > last_t) last_t = s_tc[sym];
      end_cyc = last_t + 6000;
      if (flush_case != 0) flush_cyc = s_tc[n_sym / 4] - SEAL_LEAD - 1500;
      if (disable_case != 0) begin
        disable_cyc = s_tc[n_sym / 2] - LOOKAHEAD - 20000;
        for (int i = sched_q.size() - 1; i >= 0; i--) begin
          if (s_car[sched_q[i]] == 1 && s_tc[sched_q[i]] - LOOKAHEAD > disable_cyc) begin
            s_dead[sched_q[i]] = 1;
            sched_q.delete(i);
          end
        end
      end
    end
    $display("tb_fh_sym: %0d symbols, %0d frames, offset %0d, ext %0d, start %0d/%0d, full %0d part %0d early %0d late %0d dup %0d bad %0d sealcut %0d stray %0d zero %0d flush %0d disable %0d dwpts %0d",
             n_sym, n_frame, car_offset, ext_cp1, start_sf, start_sym, full_pct, part_pct, early_pct, late_pct, dup_pct,
             bad_pct, sealcut_pct, stray_n, zero_case, flush_case, disable_case, dwpts_cfg);
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    while (cyc < end_cyc && n_errors < 30) @(posedge i_clk);
    repeat (50) @(posedge i_clk);
    // final checks
    foreach (rep_q[i]) fail($sformatf("stream %0d symbol %0d never reported", rep_q[i].stream, rep_q[i].sym));
    for (int sym = 0; sym < n_sym; sym++) begin
      if (s_sent[sym] && !s_dead[sym] && !s_desc[sym]) fail($sformatf("symbol %0d never answered", sym));
      if (s_sent[sym] && !s_dead[sym])
        for (int a = 0; a < N_ANT; a++) if (s_rep[sym][a] == 0) fail($sformatf("symbol %0d antenna %0d never sealed", sym, a));
    end
    for (int k = 0; k < N_FH_CNT; k++)
      if (cnt_dut[k] != cnt_model[k]) fail($sformatf("counter %0d: %0d events, model %0d", k, cnt_dut[k], cnt_model[k]));
    if (o_busy) fail("busy at the end");
    if (sched_q.size() != 0) fail($sformatf("%0d symbols never taken", sched_q.size()));
    if (n_done + n_err == 0) fail("no grid reported");
    $display("tb_fh_sym: verdicts on time %0d early %0d late %0d not tx %0d format %0d; PRBs granted %0d; grids done %0d, errors %0d; job zeros %0d, stray zeros %0d",
             n_verdict[VERDICT_ON_TIME], n_verdict[VERDICT_EARLY], n_verdict[VERDICT_LATE], n_verdict[VERDICT_NOT_TX],
             n_verdict[VERDICT_FORMAT], n_granted, n_done, n_err, n_zero_sent, n_stray_zero);
    $display("tb_fh_sym: counters on time %0d late %0d duplicate %0d missing %0d", cnt_dut[FH_CNT_ON_TIME],
             cnt_dut[FH_CNT_LATE], cnt_dut[FH_CNT_DUPLICATE], cnt_dut[FH_CNT_MISSING]);
    if (n_errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL, %0d errors", n_errors);
    $finish;
  end

  initial begin
    #(64'd2 * 64'd3000000);
    $fatal(1, "watchdog: run did not finish");
  end

  // ASSERTIONS
  a_hdr_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_res_valid |-> i_hdr_valid || $past(i_flush))
  else fail("header answer without a query on the port");

  a_claim_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_ready |-> i_claim_valid)
  else fail("claim answer without a claim on the port");

  a_sym_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_valid && !o_sym_ready && !i_flush |=> i_sym_valid && $stable(i_sym))
  else fail("symbol request withdrawn");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !$isunknown({o_sym_ready, o_desc_res_valid, o_grid_done_valid, o_grid_err_valid, o_hdr_res_valid, o_claim_ready, o_evt, o_busy}))
  else fail($sformatf("control output unknown: %b", {o_sym_ready, o_desc_res_valid, o_grid_done_valid, o_grid_err_valid, o_hdr_res_valid, o_claim_ready, o_evt, o_busy}));

  a_written_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_rb_written))
  else fail("written mask unknown");

  for (genvar s = 0; s < N_STREAM; s++) begin : g_held
    a_written_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     grid_held[s] && !i_slot_free[s] && !i_flush && !(i_job_zero_valid && int'(i_job_zero.id.stream) == s)
                     |=> $stable(o_rb_written[s]))
    else fail($sformatf("written mask of stream %0d changed between its grid done and its slot free", s));
  end

endmodule
