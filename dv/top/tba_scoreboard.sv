class tba_interval;
  longint lo;
  longint hi;
endclass

class tba_scoreboard;
  tba_ref_model   model;
  tba_dac_monitor mon;
  tba_coverage    cov;
  int             n_errors;
  int             n_checked_zero;
  int             n_first;
  int             n_last;
  int             n_zero_sym;
  int             n_energy;
  int             max_print = 12;

  function new(tba_ref_model model, tba_dac_monitor mon);
    this.model = model;
    this.mon = mon;
  endfunction

  function void error(string msg);
    n_errors++;
    if (n_errors <= max_print) $error("[sb] %s", msg);
  endfunction

  function tba_cfg bank_at(longint cycle);
    longint f = (cycle - model.frame_start(0)) / model.FRAME;
    if (cycle < model.frame_start(0)) f = 0;
    return model.bank(int'(f));
  endfunction

  // Gate intervals of every carrier on antenna a, as DAC cycles
  function void gates(int a, ref tba_interval out[$]);
    tba_interval all[$];
    out.delete();
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < model.syms[c].size(); i++) begin
        tba_sym s = model.syms[c][i];
        // a carrier at gain zero adds exact zeros, so its gate hides nothing
        if (s.tx && model.bank(s.frame).gain[2*a+c] != 0) begin
          tba_interval g = new();
          g.lo = model.dac_start(s, a);
          g.hi = g.lo + 16 * s.gate_len;
          all.push_back(g);
        end
      end
    all.sort() with (item.lo);
    foreach (all[i]) begin
      if (out.size() > 0 && all[i].lo <= out[$].hi) begin
        if (all[i].hi > out[$].hi) out[$].hi = all[i].hi;
      end else out.push_back(all[i]);
    end
  endfunction

  function bit open_at(ref tba_interval g[$], input longint cycle);
    int lo = 0;
    int hi = g.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (g[mid].hi <= cycle) lo = mid + 1;
      else hi = mid;
    end
    return lo < g.size() && g[lo].lo <= cycle;
  endfunction

  function bit [31:0] sample(longint cycle, int a, output bit found);
    int i = mon.first_at(cycle);
    found = i < mon.cyc_q.size() && mon.cyc_q[i] == cycle;
    return found ? tba_dac_monitor::lane(mon.iq_q[i], a) : 32'd0;
  endfunction

  // Checks the DAC samples captured in [from, to) against the model. A later
  // window of a run checked piece by piece clears from_lock.
  function void check(longint from, longint to, bit from_lock = 1);
    longint base = model.frame_start(0);
    int     first = mon.first_at(from);
    int     last = mon.first_at(to);
    tba_interval g[4][$];

    // cadence
    if (first >= last) begin
      error($sformatf("no DAC sample between %0d and %0d", from, to));
      return;
    end
    if (from_lock && mon.cyc_q[first] > base)
      error($sformatf("DAC valid starts at %0d, after the first frame start %0d", mon.cyc_q[first], base));
    if (mon.cyc_q[first] <= model.p)
      error($sformatf("DAC valid at %0d, before the locking pulse %0d", mon.cyc_q[first], model.p));
    for (int i = first; i < last; i++) begin
      if ((mon.cyc_q[i] - base) % 4 != 0) begin
        error($sformatf("DAC valid at %0d off the cadence of %0d", mon.cyc_q[i], base));
        break;
      end
      if (i > first && mon.cyc_q[i] != mon.cyc_q[i-1] + 4) begin
        error($sformatf("DAC valid gap between %0d and %0d", mon.cyc_q[i-1], mon.cyc_q[i]));
        break;
      end
    end

    // exact zeros wherever no gate is open
    for (int a = 0; a < 4; a++) begin
      int k = 0;
      gates(a, g[a]);
      for (int i = first; i < last; i++) begin
        while (k < g[a].size() && g[a][k].hi <= mon.cyc_q[i]) k++;
        if (!(k < g[a].size() && g[a][k].lo <= mon.cyc_q[i])) begin
          n_checked_zero++;
          if (tba_dac_monitor::lane(mon.iq_q[i], a) != 0)
            error($sformatf("antenna %0d cycle %0d (+%0d from frame 0): %h outside every gate",
                            a, mon.cyc_q[i], mon.cyc_q[i] - base, tba_dac_monitor::lane(mon.iq_q[i], a)));
        end
      end
    end

    // symbol edges and contents
    for (int c = 0; c < 2; c++)
      for (int k = 0; k < model.syms[c].size(); k++) begin
        tba_sym s = model.syms[c][k];
        bit     compared = 0;
        // symbols the model did not settle are only checked for their gate
        if (!s.tx || (s.desc == null && s.why == "")) continue;
        for (int a = 0; a < 4; a++) begin
          longint st = model.dac_start(s, a);
          longint en = st + 16 * s.gate_len;
          bit     nz;
          bit     found;
          bit [31:0] v;
          if (st < mon.cyc_q[first] || en + 64 > mon.cyc_q[last-1]) continue;
          compared = 1;
          nz = !s.zero_ant[a] && s.desc != null && model.bank(s.frame).gain[2*a+c] != 0 &&
               model.grid_nonzero(s, a);
          // first sample after a gap
          if (nz && s.win_len == 0 && !open_at(g[a], st - 4)) begin
            v = sample(st, a, found);
            n_first++;
            if (!found || v == 0)
              error($sformatf("car %0d ant %0d sf %0d sym %0d: no energy in its first sample at %0d",
                              c, a, s.sf, s.sym, st));
          end
          // last sample before a gap
          if (nz && s.win_len == 0 && !open_at(g[a], en)) begin
            v = sample(en - 4, a, found);
            n_last++;
            if (!found || v == 0)
              error($sformatf("car %0d ant %0d sf %0d sym %0d: no energy in its last sample at %0d",
                              c, a, s.sf, s.sym, en - 4));
          end
          // energy inside a transmitted symbol
          if (nz) begin
            bit any = 0;
            for (int i = mon.first_at(st); i < last && mon.cyc_q[i] < en; i++)
              if (tba_dac_monitor::lane(mon.iq_q[i], a) != 0) begin
                any = 1;
                break;
              end
            n_energy++;
            if (!any) error($sformatf("car %0d ant %0d sf %0d sym %0d: no energy at all", c, a, s.sf, s.sym));
          end
          // a zero symbol stays zero away from its neighbours when the other carrier is silent
          if (!nz && bank_at(st).cfr_bypass == 2'b11) begin
            longint lo = st + 16 * (s.win_len + 32);
            longint hi = en - 16 * 32;
            if (lo < hi && !other_open(1 - c, a, lo, hi)) begin
              n_zero_sym++;
              for (int i = mon.first_at(lo); i < last && mon.cyc_q[i] < hi; i++)
                if (tba_dac_monitor::lane(mon.iq_q[i], a) != 0) begin
                  error($sformatf("car %0d ant %0d sf %0d sym %0d (%s): %h at %0d in a zero symbol",
                                  c, a, s.sf, s.sym, s.why, tba_dac_monitor::lane(mon.iq_q[i], a), mon.cyc_q[i]));
                  break;
                end
            end
          end
        end
        if (compared && cov != null) cov.symbol(model, s, k > 0 ? model.syms[c][k-1] : null);
      end
  endfunction

  function bit other_open(int c, int a, longint lo, longint hi);
    for (int k = 0; k < model.syms[c].size(); k++) begin
      tba_sym s = model.syms[c][k];
      longint st;
      if (!s.tx || model.bank(s.frame).gain[2*a+c] == 0) continue;
      st = model.dac_start(s, a);
      if (st < hi && st + 16 * s.gate_len > lo) return 1;
    end
    return 0;
  endfunction

  function void report();
    $display("[sb] zero samples checked %0d, first samples %0d, last samples %0d, energy %0d, zero symbols %0d, errors %0d",
             n_checked_zero, n_first, n_last, n_energy, n_zero_sym, n_errors);
  endfunction
endclass
