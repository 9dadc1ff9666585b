// Written PRBs of one stream symbol
class tba_fh_slot;
  bit        mask[100];
  int        val[100][24];
  int        n_written;
  longint    done_at = -1;  // cycle of the commit that completed it
endclass

// Reference model of the DMA build with the descriptor match left out: the
// fronthaul model settles every symbol itself
class tba_fh_ref_model extends tba_ref_model;
  virtual function void match(tba_desc descs[$], int c);
  endfunction
endclass

typedef enum int {
  FH_EVT_SEQ_CLEAR,   // no expected SEQ_ID on any stream (ENABLE rise)
  FH_EVT_SEQ_STREAM   // no expected SEQ_ID on one stream (table write)
} tba_fh_evt_e;

class tba_fh_evt;
  longint      cycle;
  tba_fh_evt_e kind;
  int          stream;
endclass

// Outcome of every frame, the written masks and values, and the counters of the page
class tba_fh_model;
  localparam longint WIN_OPEN = 35358;
  localparam longint WIN_CLOSE = 21800;
  localparam longint CHECK_LAT = 300;  // beat at the port to its check, with margin
  localparam int RESET_SEEN = 8;       // cycles of each clock until both sides see a reset end

  tba_ref_model model;
  tba_fh_coverage cov;
  tba_fh_slot   slots[longint];
  int           cnt[14];
  int           n_stim_errors;
  bit           seq_valid[8];
  bit [7:0]     seq_next[8];
  tba_fh_evt    events[$];
  int           next_frame;      // first frame of the driver's list not judged yet
  longint       settled_to;      // symbols sealed before this cycle are settled
  int           settle_idx[2];
  bit           unlocked;        // after a core reset, until the next lock's plan
  longint       flushed_at = -1; // cycle of a relock under the current plan
  longint       flush_end;       // the relock flush seen over by then
  int           n_settled;
  int           n_zero_syms;
  int           n_partial;
  string        names[14] = '{"FH_RECEIVED", "FH_ON_TIME", "FH_EARLY", "FH_LATE", "FH_NOT_TX", "FH_CORRUPT",
                              "FH_FILTERED", "FH_UNKNOWN", "FH_UNSUPPORTED", "FH_FORMAT", "FH_SEQUENCE",
                              "FH_DUPLICATE", "FH_MISSING", "FH_OVERFLOW"};
  int           max_print = 20;
  bit           debug;

  function new(tba_ref_model model);
    this.model = model;
    debug = $test$plusargs("fh_debug");
  endfunction

  function void reset_counts();
    foreach (cnt[i]) cnt[i] = 0;
    slots.delete();
    unlocked = 1;
    foreach (seq_valid[i]) seq_valid[i] = 0;
  endfunction

  function void stim_error(string msg);
    n_stim_errors++;
    if (n_stim_errors <= max_print) $error("[fh model] stimulus: %s", msg);
  endfunction

  function void add_event(longint cycle, tba_fh_evt_e kind, int stream = -1);
    tba_fh_evt e = new();
    e.cycle = cycle;
    e.kind = kind;
    e.stream = stream;
    events.push_back(e);
  endfunction

  function longint key(tba_sym s, int a);
    return ((longint'(s.car) * 4 + a) * 65536 + s.frame) * 256 + s.sf * 16 + s.sym;
  endfunction

  function tba_fh_slot slot(tba_sym s, int a);
    longint k = key(s, a);
    if (!slots.exists(k)) slots[k] = new();
    return slots[k];
  endfunction

  static function longint out_time(tba_sym s);
    return s.start - tba_pkg::L_OUT;
  endfunction

  static function longint seal_of(tba_sym s);
    return out_time(s) - tba_fh_pkg::SEAL_LEAD;
  endfunction

  // Symbol of carrier c that a tag names, among the symbols the model lists
  function tba_sym find(int c, bit [7:0] frame_id, int sf, int sym);
    for (int sfn = frame_id; sfn < 1024; sfn += 256) begin
      int k = model.tag_key(sfn, sf, sym);
      if (sf < 10 && model.by_tag[c].exists(k)) return model.by_tag[c][k];
    end
    return null;
  endfunction

  function tba_sym prev_tx(tba_sym x);
    tba_sym p = null;
    foreach (model.syms[x.car][i]) begin
      if (model.syms[x.car][i] == x) return p;
      if (model.syms[x.car][i].tx) p = model.syms[x.car][i];
    end
    return null;
  endfunction

  // The timer takes frame f's bank LOOKAHEAD before the frame's output start
  function tba_cfg bank_in_force(longint cycle);
    longint first = model.frame_start(0) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD;
    if (cycle < first) return model.bank(0);
    return model.bank(int'((cycle - first) / model.FRAME));
  endfunction

  // Open from its record until every stream of its carrier is complete or the seal
  function bit is_open(tba_sym x, longint cycle);
    bit all_done = 1;
    if (!x.tx || cycle < out_time(x) - tba_pkg::LOOKAHEAD || cycle >= seal_of(x)) return 0;
    if (flushed_at >= 0 && cycle >= flushed_at) return 0;
    for (int a = 0; a < 4; a++) begin
      longint k = key(x, a);
      if (!slots.exists(k) || slots[k].n_written < x.n_rb || slots[k].done_at >= cycle) all_done = 0;
    end
    return !all_done;
  endfunction

  // Steps 10 and 11 for a header checked at this cycle: FH_FORMAT, FH_NOT_TX or -1.
  // A tag of an open symbol is that symbol, other tags follow the bank in force.
  function int tag_fault(tba_fh_frame f, int c, longint cycle);
    tba_sym x = find(c, f.frame_id, f.sf, f.sym);
    tba_cfg b = bank_in_force(cycle);
    bit     ext = b.is_ext(c, f.sf);
    int     kind = b.sf_kind(f.sf);
    int     offset;
    int     limit;
    if (x != null && is_open(x, cycle)) return -1;
    if (ext && f.sym >= 12) return tba_fh_pkg::FH_CNT_FORMAT;
    // symbols 0 and 7 of a normal-CP subframe carry the long CP
    if (ext) offset = 2560 * f.sym;
    else offset = 2192 * f.sym + (f.sym == 0 ? 0 : f.sym <= 7 ? 16 : 32);
    limit = (kind == 0) ? 30720 : (kind == 1) ? (ext ? b.dwpts_ext : b.dwpts_norm) : 0;
    if (!b.car_en[c] || offset >= limit) return tba_fh_pkg::FH_CNT_NOT_TX;
    return -1;
  endfunction

  // SEQUENCE
  function void apply_events(longint upto);
    while (events.size() > 0 && events[0].cycle <= upto) begin
      tba_fh_evt e = events.pop_front();
      case (e.kind)
        FH_EVT_SEQ_CLEAR: foreach (seq_valid[i]) seq_valid[i] = 0;
        FH_EVT_SEQ_STREAM: seq_valid[e.stream] = 0;
      endcase
    end
  endfunction

  function void check_seq(tba_fh_frame f, int s);
    bit [7:0] seq = f.seq;
    if (seq_valid[s] && seq != seq_next[s]) begin
      cnt[tba_fh_pkg::FH_CNT_SEQUENCE]++;
      f.seq_gap = 1;
      if (debug) $display("[fh model] stream %0d: SEQ_ID %0d, expected %0d", s, seq, seq_next[s]);
    end
    seq_valid[s] = 1;
    seq_next[s] = seq + 8'd1;
  endfunction

  // OUTCOME OF ONE FRAME
  // Returns the counter index, -1 for a frame of step 3 and -2 for one never taken
  function int judge(tba_fh_frame f);
    int        e = f.e_off();
    int        len = f.length();
    int        p = f.p_field();
    tba_fh_cfg cfg = f.cfg;
    int        s;
    int        c;
    int        kind;
    tba_sym    x;
    longint    t;
    bit        seal_cut = 0;
    tba_fh_slot sl;
    int        pos;
    int        end_at;
    bit        seen[100];

    // a frame cut by a core reset is lost, one that starts before both sides
    // have seen the later reset end is dropped whole, and neither is counted
    if (f.cut_core || f.fh_since_reset <= 0) return -2;
    if (f.fh_since_reset <= RESET_SEEN || f.core_since_reset <= RESET_SEEN + 1) begin
      stim_error($sformatf("%s: starts %0d stream cycles after a reset, where it may or may not be taken",
                           f.describe(), f.fh_since_reset));
      return -3;
    end
    cnt[tba_fh_pkg::FH_CNT_RECEIVED]++;
    if (f.overflow) return tba_fh_pkg::FH_CNT_OVERFLOW;
    if (f.cut_reset) return tba_fh_pkg::FH_CNT_CORRUPT;
    if (!cfg.enable || f.disabled_mid) return -1;
    if (flushed_at >= 0 && f.first_cycle < flushed_at && f.last_cycle + CHECK_LAT >= flushed_at) begin
      if (f.last_cycle >= flushed_at) return -1;
      stim_error($sformatf("%s: checked about when the relock flush comes", f.describe()));
      return -3;
    end
    if (f.tuser || f.keep_fault != 0 || len < e + 4) return tba_fh_pkg::FH_CNT_CORRUPT;

    // filter
    if (cfg.mac_check && f.dmac != cfg.mac) return tba_fh_pkg::FH_CNT_FILTERED;
    if (f.second_tag || f.ethertype != tba_fh_pkg::ETH_TYPE_ECPRI) return tba_fh_pkg::FH_CNT_FILTERED;
    if (cfg.vlan_check && (!f.vlan_tagged || f.tci[11:0] != cfg.vlan)) return tba_fh_pkg::FH_CNT_FILTERED;

    // eCPRI common header and length
    if (f.revision != 1 || f.c_bit || f.msg_type != 0) return tba_fh_pkg::FH_CNT_UNSUPPORTED;
    if ((len != e + 4 + p && !(len == 60 && e + 4 + p < 60)) || p < 12 || len > tba_fh_pkg::MAX_FRAME_BYTES)
      return tba_fh_pkg::FH_CNT_CORRUPT;
    if (!f.e_bit || f.subseq != 0) return tba_fh_pkg::FH_CNT_UNSUPPORTED;
    s = cfg.stream_of(f.pc_id);
    if (s < 0) return tba_fh_pkg::FH_CNT_UNKNOWN;
    if (f.stream >= 0 && s != f.stream) stim_error($sformatf("%s: the table gives stream %0d", f.describe(), s));

    // from here on the SEQ_ID is checked
    check_seq(f, s);
    c = s % 2;
    f.verdict = tba_fh_pkg::FH_CNT_FORMAT;
    if (!f.dir || f.pver != 1 || f.filter != 0 || f.sf >= 10 || f.slot != 0 || f.sym >= 14)
      return tba_fh_pkg::FH_CNT_FORMAT;
    // the header is checked somewhere in the first CHECK_LAT cycles, so both ends must agree
    kind = tag_fault(f, c, f.first_cycle - 20);
    if (kind != tag_fault(f, c, f.first_cycle + CHECK_LAT)) begin
      stim_error($sformatf("%s: sent where its symbol opens or closes, or the frame bank changes", f.describe()));
      return -3;
    end
    if (kind >= 0) begin
      f.verdict = kind;
      return kind;
    end

    // a relock flush leaves no reference symbol
    if (flushed_at >= 0 && f.first_cycle >= flushed_at) begin
      if (f.first_cycle <= flush_end + CHECK_LAT) begin
        stim_error($sformatf("%s: starts during the relock flush", f.describe()));
        return -3;
      end
      return check_when(f, WHEN_EARLY, tba_fh_pkg::FH_CNT_EARLY);
    end

    // timing against the stream's slot
    x = find(c, f.frame_id, f.sf, f.sym);
    if (x == null || !x.tx) begin
      if (f.when == WHEN_EARLY) return check_when(f, WHEN_EARLY, tba_fh_pkg::FH_CNT_EARLY);
      if (f.when == WHEN_LATE) return check_when(f, WHEN_LATE, tba_fh_pkg::FH_CNT_LATE);
      stim_error($sformatf("%s: names no listed symbol", f.describe()));
      return -3;
    end
    sl = slot(x, s / 2);
    t = out_time(x);
    if (f.first_cycle >= seal_of(x)) return check_when(f, WHEN_LATE, tba_fh_pkg::FH_CNT_LATE);
    if (sl.n_written == x.n_rb) begin
      if (f.first_cycle < sl.done_at + CHECK_LAT) begin
        stim_error($sformatf("%s: too close to the commit that completed its symbol", f.describe()));
        return -3;
      end
      return check_when(f, WHEN_LATE, tba_fh_pkg::FH_CNT_LATE);
    end
    if (f.first_cycle >= seal_of(x)) return check_when(f, WHEN_LATE, tba_fh_pkg::FH_CNT_LATE);
    if (f.first_cycle >= t - WIN_OPEN && f.last_cycle <= t - WIN_CLOSE) begin
      if (f.when != WHEN_WINDOW && f.when != WHEN_ANY) return check_when(f, WHEN_WINDOW, -3);
    end else if (f.first_cycle >= t - WIN_OPEN && f.first_cycle + CHECK_LAT < seal_of(x) &&
                 f.last_cycle > seal_of(x)) begin
      seal_cut = 1;
      if (f.when != WHEN_SEAL_CUT) return check_when(f, WHEN_SEAL_CUT, -3);
    end else if (f.first_cycle + CHECK_LAT < t - tba_pkg::LOOKAHEAD) begin
      return check_when(f, WHEN_EARLY, tba_fh_pkg::FH_CNT_EARLY);
    end else begin
      tba_sym pv = prev_tx(x);
      if (pv != null && slot(pv, s / 2).n_written == 0 && f.first_cycle + CHECK_LAT < seal_of(pv))
        return check_when(f, WHEN_EARLY, tba_fh_pkg::FH_CNT_EARLY);
      stim_error($sformatf("%s: sent outside the window (open %0d, close %0d, seal %0d)", f.describe(),
                           t - WIN_OPEN, t - WIN_CLOSE, seal_of(x)));
      return -3;
    end

    // sections
    f.verdict = tba_fh_pkg::FH_CNT_ON_TIME;
    f.seal_cut = seal_cut;
    pos = e + 12;
    end_at = e + 4 + p;
    foreach (f.sections[i]) begin
      tba_fh_section sec = f.sections[i];
      int n = (sec.num_field == 0) ? x.n_rb - sec.start : sec.num_field;
      bit [3:0] w = sec.has_hdr ? sec.width : cfg.comp_width;
      bit [3:0] m = sec.has_hdr ? sec.meth : cfg.comp_meth;
      bit hdr = cfg.comp_hdr;
      int prb;
      if (hdr != sec.has_hdr) stim_error($sformatf("%s: udCompHdr presence differs from FH_COMP", f.describe()));
      if (pos + 4 + (hdr ? 2 : 0) > end_at) return tba_fh_pkg::FH_CNT_CORRUPT;
      if (sec.rb || sec.sym_inc || sec.start >= x.n_rb || sec.start + n > x.n_rb) return tba_fh_pkg::FH_CNT_FORMAT;
      if (!((w == 9 && m == 1) || (w == 0 && m == 0))) return tba_fh_pkg::FH_CNT_FORMAT;
      prb = (w == 9) ? tba_fh_pkg::PRB_BYTES_BFP : tba_fh_pkg::PRB_BYTES_16;
      if ((w == 9) != sec.bfp) stim_error($sformatf("%s: PRB encoding differs from the width", f.describe()));
      if (sec.bfp && sec.exp_force > 7) return tba_fh_pkg::FH_CNT_FORMAT;
      if (pos + 4 + (hdr ? 2 : 0) + n * prb > end_at) return tba_fh_pkg::FH_CNT_CORRUPT;
      pos += 4 + (hdr ? 2 : 0) + n * prb;
    end
    if (end_at - pos >= 1 && end_at - pos <= 3) return tba_fh_pkg::FH_CNT_CORRUPT;
    if (end_at - pos >= 4) stim_error($sformatf("%s: %0d bytes after the last section", f.describe(), end_at - pos));
    if (seal_cut) return tba_fh_pkg::FH_CNT_LATE;

    // commit
    foreach (f.sections[i]) begin
      tba_fh_section sec = f.sections[i];
      for (int k = 0; k < sec.count; k++) begin
        int rb = sec.start + k;
        if (sl.mask[rb] || seen[rb]) begin
          cnt[tba_fh_pkg::FH_CNT_DUPLICATE]++;
          f.n_dup++;
          continue;
        end
        seen[rb] = 1;
        for (int j = 0; j < 24; j++) sl.val[rb][j] = sec.dec[k][j];
      end
    end
    foreach (seen[rb])
      if (seen[rb]) begin
        sl.mask[rb] = 1;
        sl.n_written++;
      end
    if (sl.n_written == x.n_rb) sl.done_at = f.last_cycle;
    return tba_fh_pkg::FH_CNT_ON_TIME;
  endfunction

  function int check_when(tba_fh_frame f, tba_fh_when_e seen, int result);
    if (f.when != seen && f.when != WHEN_ANY) begin
      stim_error($sformatf("%s: meant %s, sent %s", f.describe(), f.when.name(), seen.name()));
      return -3;
    end
    f.verdict = (seen == WHEN_EARLY || seen == WHEN_LATE) ? result : tba_fh_pkg::FH_CNT_ON_TIME;
    return result;
  endfunction

  // Judges every frame of the driver's list that ended before cycle upto
  function void judge_sent(tba_fh_driver drv, longint upto);
    while (next_frame < drv.sent.size()) begin
      tba_fh_frame f = drv.sent[next_frame];
      int          o;
      if (f.last_cycle < 0 || f.last_cycle + CHECK_LAT > upto) break;
      apply_events(f.first_cycle);
      o = judge(f);
      f.outcome = o;
      if (cov != null && o != -3) cov.frame(f, o);
      if (debug) $display("[fh model] %s: %s", f.describe(), o >= 0 ? names[o] : $sformatf("%0d", o));
      if (o >= 0) cnt[o]++;
      // the PRB values live on in the slots, the frame keeps its header
      foreach (f.sections[i]) begin
        f.sections[i].raw.delete();
        f.sections[i].mant.delete();
        f.sections[i].dec.delete();
      end
      f.bytes.delete();
      next_frame++;
    end
  endfunction

  function bit pending_before(tba_fh_driver drv, longint cycle);
    if (next_frame < drv.sent.size() && drv.sent[next_frame].first_cycle < cycle) return 1;
    if (drv.cur != null && drv.cur.first_cycle < cycle) return 1;
    return 0;
  endfunction

  // SETTLING
  // Every transmitted symbol sealed before cycle upto gets its decoded grid,
  // zeros where no PRB was written, or becomes a zero symbol counted missing
  function void settle(tba_fh_driver drv, longint upto);
    if (unlocked) return;
    // symbols the flush cleared are never sealed
    if (flushed_at >= 0 && upto > flushed_at) upto = flushed_at;
    for (int c = 0; c < 2; c++)
      for (int i = settle_idx[c]; i < model.syms[c].size(); i++) begin
        tba_sym  x = model.syms[c][i];
        tba_desc d;
        if (seal_of(x) >= upto) break;
        settle_idx[c] = i + 1;
        if (!x.tx) continue;
        d = new();
        d.car = c;
        d.sfn = x.sfn;
        d.sf = x.sf;
        d.sym = x.sym;
        d.cp_ext = x.cp_ext;
        d.first_rb = 0;
        d.rb_cnt = x.n_rb;
        d.posted = 1;
        d.used = 1;
        x.why = "";
        for (int a = 0; a < 4; a++) begin
          tba_fh_slot sl = slot(x, a);
          bit [31:0] g[$];
          d.grid_of_ant[a] = a;
          x.zero_ant[a] = 0;
          if (debug) $display("[fh model] settle car %0d ant %0d %0d/%0d/%0d: %0d RBs written", c, a, x.sfn % 256,
                              x.sf, x.sym, sl.n_written);
          if (sl.n_written == 0) begin
            x.zero_ant[a] = 1;
            x.why = "missing descriptor";
            cnt[tba_fh_pkg::FH_CNT_MISSING]++;
            n_zero_syms++;
          end else if (sl.n_written < x.n_rb) n_partial++;
          if (cov != null) cov.symbol(sl.n_written, x.n_rb);
          for (int rb = 0; rb < x.n_rb; rb++)
            for (int k = 0; k < 12; k++)
              g.push_back(sl.mask[rb] ? {16'(sl.val[rb][2*k+1]), 16'(sl.val[rb][2*k])} : 32'd0);
          d.grids.push_back(g);
          slots.delete(key(x, a));
        end
        x.desc = d;
        n_settled++;
      end
    if (upto > settled_to) settled_to = upto;
  endfunction

  // Keeps judging and settling while the run goes on
  task run(tba_fh_driver drv, virtual tba_ctl_if ctl);
    forever begin
      longint upto;
      repeat (500) @(posedge ctl.clk);
      judge_sent(drv, ctl.cycle);
      upto = ctl.cycle - 2 * CHECK_LAT;
      if (pending_before(drv, upto)) continue;
      settle(drv, upto);
    end
  endtask

  function void report();
    $display("[fh model] frames judged %0d, symbols settled %0d (%0d zero stream symbols, %0d partly written)",
             next_frame, n_settled, n_zero_syms, n_partial);
  endfunction
endclass
