class tba_rx_scoreboard;
  tba_rx_model     model;
  tba_rx_ddr_model ddr;
  tba_rx_sw_model  sw;
  tba_rx_coverage  cov;
  longint          t0;
  int              n_errors;

  // settings of the test
  bit     lost_allowed;        // write stalls may exhaust the pool
  longint lost_from;           // windows that overlap [lost_from, lost_to] may lose antennas
  longint lost_to;
  // A record decided while jobs are backed up behind a write stall may be
  // refused: no slot on any antenna and four overruns. Only windows that
  // start in [refuse_from, refuse_to] may be refused, and only behind a
  // backlog (see may_refuse).
  bit     refuse_allowed;
  longint refuse_from;
  longint refuse_to;
  longint lat_lo = 2048;       // window end to slot start, least
  longint lat_hi = 60000;      // window end to slot start, most
  longint publish_margin = -1; // window end to published slot, -1 for no check

  // results
  int n_slots;
  int n_hdr_err;
  int n_lost;
  int n_bus_err_status;
  int n_drop[string];
  int n_ambiguous;
  longint lat_least = -1;  // window end to published slot
  longint lat_most = -1;
  string drop_lines[$];

  function new(tba_rx_model model, tba_rx_ddr_model ddr, tba_rx_sw_model sw, tba_rx_coverage cov);
    this.model = model;
    this.ddr = ddr;
    this.sw = sw;
    this.cov = cov;
  endfunction

  function void error(string msg);
    n_errors++;
    $error("[sb] %s", msg);
  endfunction

  // RING STATE OVER TIME (case cycles)
  function int prod_at(int r, longint t);
    int v = 0;
    for (int i = 0; i < ddr.prod_at[r].size(); i++) if (ddr.prod_at[r][i] - t0 + 1 <= t) v = ddr.prod_val[r][i];
    return v;
  endfunction

  function int cons_at(int r, longint t);
    int v = 0;
    for (int i = 0; i < sw.cons_at[r].size(); i++) if (sw.cons_at[r][i] <= t) v = sw.cons_val[r][i];
    return v;
  endfunction

  // Running: by software writes, stopped by a header error until restarted
  function bit running_at(int r, longint t);
    longint last = -1;
    bit     v = 0;
    for (int i = 0; i < sw.run_at[r].size(); i++)
      if (sw.run_at[r][i] <= t) begin
        last = sw.run_at[r][i];
        v = sw.run_val[r][i];
      end
    foreach (ddr.closed[k])
      if (ddr.closed[k].ring == r && ddr.closed[k].header.resp != 2'b00 &&
          ddr.closed[k].closed_at - t0 + 1 <= t && ddr.closed[k].closed_at - t0 + 1 > last)
        v = 0;
    return v;
  endfunction

  // Points in [lo, hi] at which the state of ring r may change
  function void change_points(int r, longint lo, longint hi, ref longint pts[$]);
    pts.delete();
    pts.push_back(lo);
    for (int i = 0; i < ddr.prod_at[r].size(); i++)
      if (ddr.prod_at[r][i] - t0 + 1 > lo && ddr.prod_at[r][i] - t0 + 1 <= hi) pts.push_back(ddr.prod_at[r][i] - t0 + 1);
    for (int i = 0; i < sw.cons_at[r].size(); i++)
      if (sw.cons_at[r][i] > lo && sw.cons_at[r][i] <= hi) pts.push_back(sw.cons_at[r][i]);
    for (int i = 0; i < sw.run_at[r].size(); i++)
      if (sw.run_at[r][i] > lo && sw.run_at[r][i] <= hi) pts.push_back(sw.run_at[r][i]);
    foreach (ddr.closed[k])
      if (ddr.closed[k].ring == r && ddr.closed[k].closed_at - t0 + 1 > lo && ddr.closed[k].closed_at - t0 + 1 <= hi)
        pts.push_back(ddr.closed[k].closed_at - t0 + 1);
  endfunction

  // Bit 0: the state can hold, bit 1: it can fail, over [lo, hi]
  function bit [1:0] full_over(int r, longint lo, longint hi);
    longint pts[$];
    bit [1:0] v = 0;
    change_points(r, lo, hi, pts);
    foreach (pts[i]) begin
      bit running = running_at(r, pts[i]);
      bit full = ((prod_at(r, pts[i]) + 1) % sw.slots[r]) == cons_at(r, pts[i]);
      if (running) v |= full ? 2'b01 : 2'b10;
    end
    return v;
  endfunction

  function bit [1:0] running_over(int r, longint lo, longint hi);
    longint pts[$];
    bit [1:0] v = 0;
    change_points(r, lo, hi, pts);
    foreach (pts[i]) v |= running_at(r, pts[i]) ? 2'b01 : 2'b10;
    return v;
  endfunction

  function bit may_lose(tba_rx_sym s);
    return lost_allowed && s.last_cycle >= lost_from && s.first_cycle <= lost_to;
  endfunction

  // Symbols of the lock whose jobs may still wait in the job queue when the
  // record of s is decided: their windows have ended and their slots were not
  // published by then. The decision is 16 samples before the window, taken a
  // sample earlier here for the order of the streams.
  function int backlog_at(tba_rx_sym s);
    longint decided = s.first_cycle - 16 * 17;
    int     n = 0;
    foreach (model.syms[i]) begin
      tba_rx_sym o = model.syms[i];
      if (o.prach || o.lock != s.lock || o.last_cycle >= s.first_cycle || o.outcome == "refused") continue;
      if (o.trace == null || o.trace.closed_at - t0 + 1 > decided) n++;
    end
    return n;
  endfunction

  // A refusal leaves fewer than four free entries beside the other carrier's
  // four promised ones, so nine queued jobs, which three symbols or more hold.
  // PRACH repetitions have promises of their own and only the span applies.
  function bit may_refuse(tba_rx_sym s);
    if (!refuse_allowed || s.first_cycle < refuse_from || s.first_cycle > refuse_to) return 0;
    return s.prach || backlog_at(s) >= 3;
  endfunction

  // Overruns of a symbol without a slot whose lost antennas are never seen
  function bit overruns_unseen(tba_rx_sym s);
    return s.trace == null && s.outcome != "refused" && (may_lose(s) || may_refuse(s));
  endfunction

  function bit size_fails(tba_rx_sym s);
    int r = s.ring();
    int d = s.data_bytes();
    return d > sw.block_stride[r] || 64 + 3 * sw.block_stride[r] + d > sw.slot_stride[r];
  endfunction

  function bit [31:0] word0(tba_rx_sym s);
    return 32'(s.sfn) | (32'(s.subframe) << 10) | (32'(s.symbol) << 14) | (32'(s.car) << 18) |
           (32'(s.prach) << 19) | (32'(s.cp_ext) << 20);
  endfunction

  // Window end (PRACH: last sequence sample) to published slot, most
  function longint latest(tba_rx_sym s);
    return (s.prach ? lat_hi - model.lat_max + model.lat_prach : lat_hi) + model.stall_delay(s);
  endfunction

  function bit tag_matches(tba_rx_slot_trace t, tba_rx_sym s);
    return t.hdr[0] == word0(s) && t.closed_at - t0 > s.last_cycle;
  endfunction

  // SLOT CHECK
  function void check_slot(tba_rx_sym s, tba_rx_slot_trace t, int prod, int seq);
    int r = s.ring();
    bit [31:0] w1 = s.prach ? 32'(s.format) : 32'(s.n_rb) | (32'(s.comp) << 8);
    longint start = (t.data.size() > 0) ? t.data[0].aw_shown : t.header.aw_shown;
    if (t.slot != prod) error($sformatf("%s: written to slot %0d, expected slot %0d", s.tag(), t.slot, prod));
    if (t.hdr[1] != w1) error($sformatf("%s: header word 1 %h, expected %h", s.tag(), t.hdr[1], w1));
    if (t.hdr[3] != 32'(seq)) error($sformatf("%s: sequence number %0d, expected %0d", s.tag(), t.hdr[3], seq));
    if (t.hdr[4] != 32'(s.data_bytes()))
      error($sformatf("%s: header word 4 %h, expected %0d data bytes", s.tag(), t.hdr[4], s.data_bytes()));
    for (int w = 5; w < 16; w++) if (t.hdr[w] != 0) error($sformatf("%s: header word %0d is %h", s.tag(), w, t.hdr[w]));
    if (running_over(r, s.last_cycle, start - t0) == 2'b10)
      error($sformatf("%s: slot started while the ring was not running", s.tag()));
    for (int a = 0; a < 4; a++) begin
      bit [7:0] st = t.hdr[2][8*a+:8];
      if (st[7:3] != 0) error($sformatf("%s: antenna %0d status %h has reserved bits", s.tag(), a, st));
      if (st[2] != t.bus_err[a])
        error($sformatf("%s: antenna %0d bus-error status %0d, the port saw %0s", s.tag(), a, st[2],
                        t.bus_err[a] ? "an error response" : "none"));
      if (st[2]) n_bus_err_status++;
      if (st[0]) begin
        n_lost++;
        if (!may_lose(s)) error($sformatf("%s: antenna %0d lost", s.tag(), a));
        if (t.bytes[a] != 0 || t.bad_order[a]) error($sformatf("%s: lost antenna %0d has its block written", s.tag(), a));
      end else if (t.bytes[a] != s.padded() || t.bad_order[a]) begin
        error($sformatf("%s: antenna %0d block written %0d bytes%s, expected %0d in order", s.tag(), a, t.bytes[a],
                        t.bad_order[a] ? " out of order" : "", s.padded()));
      end
    end
    if (publish_margin >= 0 && t.header.resp == 2'b00 &&
        t.closed_at - t0 + 1 > s.last_cycle + (s.prach ? model.lat_prach : publish_margin) + model.stall_delay(s))
      error($sformatf("%s: published %0d cycles after its window ended", s.tag(), t.closed_at - t0 + 1 - s.last_cycle));
  endfunction

  // MATCHING
  int unmatched[$];  // symbols without a slot, by index in model.syms
  bit tail[int];     // no later slot of the ring either

  function void match(int r);
    tba_rx_slot_trace traces[$];
    int j = 0;
    int prod = 0;
    int seq = 0;
    int next_reset = 0;
    int next_clear = 0;
    foreach (ddr.closed[k]) if (ddr.closed[k].ring == r && k < ddr.closed_limit) traces.push_back(ddr.closed[k]);
    foreach (model.syms[i]) begin
      tba_rx_sym s = model.syms[i];
      longint lo = s.last_cycle + lat_lo;
      longint hi = s.last_cycle + latest(s);
      if (s.ring() != r) continue;
      while (next_reset < model.reset_at.size() && model.reset_at[next_reset] <= s.first_cycle) begin
        prod = 0;
        seq = 0;
        next_reset++;
      end
      // a CLEAR is taken only while the ring is stopped, so no slot spans it
      while (next_clear < sw.clear_at[r].size() && j < traces.size() &&
             traces[j].header.aw_at - t0 > sw.clear_at[r][next_clear]) begin
        prod = 0;
        next_clear++;
      end
      if (j < traces.size() && tag_matches(traces[j], s)) begin
        tba_rx_slot_trace t = traces[j++];
        s.trace = t;
        check_slot(s, t, prod, seq);
        if (size_fails(s)) error($sformatf("%s: written although its data does not fit the strides", s.tag()));
        if (t.header.resp == 2'b00) begin
          longint lat = t.closed_at - t0 + 1 - s.last_cycle;
          if (lat_least < 0 || lat < lat_least) lat_least = lat;
          if (lat > lat_most) lat_most = lat;
          s.outcome = "slot";
          n_slots++;
          prod = (prod + 1) % sw.slots[r];
          seq++;
        end else begin
          s.outcome = "header_err";
          n_hdr_err++;
          check_error_seen(r, t);
          drop_lines.push_back(drop_line(s));
        end
      end else begin
        unmatched.push_back(i);
        if (j >= traces.size()) tail[i] = 1;
      end
      if (s.outcome == "slot" || s.outcome == "header_err") begin
        // the ring was full from the window end to the first write
        bit [1:0] full = full_over(r, lo, s.trace.data.size() > 0 ? s.trace.data[0].aw_shown - t0 : hi);
        if (full == 2'b01) error($sformatf("%s: written although the ring was full", s.tag()));
      end
    end
    while (j < traces.size()) begin
      tba_rx_slot_trace t = traces[j++];
      error($sformatf("ring %0d slot %0d: slot for no expected symbol, header %h %h %h %h written in cycle %0d", r,
                      t.slot, t.hdr[0], t.hdr[1], t.hdr[2], t.hdr[3], t.closed_at - t0));
    end
  endfunction

  // DROPS
  // After every ring is matched, in window order, so that the backlog of a
  // refusal sees the slots of both carriers and the refusals before it.
  function void explain(int i);
    tba_rx_sym s = model.syms[i];
    int r = s.ring();
    longint lo = s.last_cycle + lat_lo;
    longint hi = s.last_cycle + latest(s);
    bit [1:0] run = running_over(r, lo, hi);
    bit [1:0] full = full_over(r, lo, hi);
    if (run == 2'b10) s.outcome = "stopped";
    else if (s.cut) s.outcome = model.locks[s.lock].ended_by_reset ? "reset" : "flush";
    else if (s.undecided) s.outcome = "skipped";
    else if (!s.required && tail.exists(i)) begin
      // no later slot of the ring either, so its slot may start after the end of the run
      s.outcome = "late";
      if (full[0]) s.maybe = "ring_full";
      else if (size_fails(s)) s.maybe = "slot_size";
    end else if (full[0]) begin
      s.outcome = "ring_full";
      if (full == 2'b11) n_ambiguous++;
      // a refused record never reaches the full check
      if (may_refuse(s)) s.maybe = "refused";
    end else if (size_fails(s)) begin
      s.outcome = "slot_size";
      if (may_refuse(s)) s.maybe = "refused";
    end else if (run[1]) s.outcome = "stopped";
    else if (may_refuse(s)) s.outcome = "refused";
    else begin
      s.outcome = "missing";
      error($sformatf("%s: no slot, window ended in cycle %0d (ring %0d PROD %0d CONS %0d)%s", s.tag(),
                      s.last_cycle, r, prod_at(r, hi), cons_at(r, hi),
                      refuse_allowed ? $sformatf(", not refused: %0d symbols unpublished at its decision, refusal span %0d to %0d",
                                                 backlog_at(s), refuse_from, refuse_to)
                                     : ""));
    end
    if (s.outcome != "missing") begin
      if (!n_drop.exists(s.outcome)) n_drop[s.outcome] = 0;
      n_drop[s.outcome]++;
      if (s.outcome != "late" && s.outcome != "skipped")
        drop_lines.push_back(drop_line(s));
    end
  endfunction

  function string drop_line(tba_rx_sym s);
    return $sformatf("%s %0d %0d %0d %0d %0d %s", s.prach ? "PDROP" : "DROP", s.lock, s.car, s.frame, s.subframe,
                     s.symbol, s.outcome);
  endfunction

  function void check_error_seen(int r, tba_rx_slot_trace t);
    for (int i = 0; i < sw.err_seen_at[r].size(); i++)
      if (sw.err_seen_at[r][i] >= t.closed_at - t0) begin
        if (sw.err_slot[r][i] != t.slot)
          error($sformatf("ring %0d: RXR_ERR_SLOT %0d, the header of slot %0d was answered SLVERR", r,
                          sw.err_slot[r][i], t.slot));
        return;
      end
    error($sformatf("ring %0d: header error on slot %0d not seen as ring ERROR by software", r, t.slot));
  endfunction

  // Slots cut by a flush or a reset must belong to symbols that the cut allowed to go
  function void check_abandoned();
    foreach (ddr.abandoned[k]) begin
      tba_rx_slot_trace t = ddr.abandoned[k];
      bit ok = 0;
      foreach (model.syms[i])
        if (model.syms[i].cut && model.syms[i].ring() == t.ring && model.syms[i].outcome != "slot") ok = 1;
      if (!ok) error($sformatf("ring %0d slot %0d: data written and no header, with no flush or reset to explain it",
                               t.ring, t.slot));
    end
  endfunction

  function void resolve_all();
    int in_span = 0;
    int behind = 0;
    for (int r = 0; r < 4; r++) match(r);
    unmatched.sort();
    foreach (unmatched[k]) explain(unmatched[k]);
    foreach (model.syms[i]) begin
      tba_rx_sym s = model.syms[i];
      if (cov != null) cov.sample_symbol(s, model.locks[s.lock].banks[s.frame]);
      if (refuse_allowed && !s.prach && s.first_cycle >= refuse_from && s.first_cycle <= refuse_to) begin
        in_span++;
        if (may_refuse(s)) behind++;
      end
    end
    if (cov != null) foreach (model.prach_skip_format[i]) cov.cg_rx_prach_skip.sample(model.prach_skip_format[i]);
    check_abandoned();
    foreach (ddr.closed[k])
      if (k < ddr.closed_limit && ddr.closed[k].header.resp == 2'b00 && !ddr.closed[k].dumped)
        error($sformatf("ring %0d slot %0d published but never read by software", ddr.closed[k].ring,
                        ddr.closed[k].slot));
    $display("[sb] %0d slots, %0d header errors, %0d lost antennas, %0d bus-error statuses, %0d ambiguous full checks",
             n_slots, n_hdr_err, n_lost, n_bus_err_status, n_ambiguous);
    $display("[sb] window end to published slot: %0d to %0d cycles", lat_least, lat_most);
    if (refuse_allowed)
      $display("[sb] records may be refused for windows starting in cycles %0d to %0d: %0d symbols there, %0d of them behind a backlog",
               refuse_from, refuse_to, in_span, behind);
    foreach (n_drop[k]) $display("[sb] dropped (%s): %0d", k, n_drop[k]);
  endfunction
endclass
