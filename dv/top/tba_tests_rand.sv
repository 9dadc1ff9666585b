class tba_tests_rand;
  tba_env       env;
  tba_rand_cfg  banks[2];
  tba_stim      stim;
  tba_ddr_knobs knobs;

  function new(tba_env env);
    this.env = env;
  endfunction

  // CRAND
  // Random banks for the first and the second frame, the second written and
  // committed while the first one plays. Random rings, RB ranges, timed
  // doorbells and DDR behaviour. Runs into subframe 0 of the second frame.
  task crand();
    longint p;
    longint length;
    longint horizon;

    knobs = new();
    if (!knobs.randomize()) env.error("DDR knobs: randomize() failed");
    knobs.print("[crand]");
    check_knobs();
    knobs.apply(env.ddr);

    banks[0] = new();
    if (!banks[0].randomize()) env.error("first bank: randomize() failed");
    banks[1] = new(banks[0]);
    if (!banks[1].randomize()) env.error("second bank: randomize() failed");
    for (int f = 0; f < 2; f++) sample_cfg(banks[f], f);

    stim = new();
    stim.set_pattern(banks[0]);
    if (!stim.randomize()) env.error("stimulus: randomize() failed");
    stim.print("[crand]");
    check_stim();
    env.full_range = stim.full_range;

    length = longint'(tba_pkg::FRAME_CYC) - banks[0].advance + tba_pkg::FRAME_CYC + tba_pkg::SUBFRAME_CYC + 60000;
    env.sw.write_config(banks[0]);
    env.sw.commit();
    for (int c = 0; c < 2; c++) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, stim.ring_size);
    p = env.ctl.cycle + 400;
    $display("[crand] programmed at %0d, lock pulse at %0d, run of %0d cycles", env.ctl.cycle, p, length);
    env.plan(banks[0], p, p + length, banks[1]);
    env.pulse.start(p);
    place_events();

    horizon = p + length + 100000;
    for (int c = 0; c < 2; c++) begin
      automatic int cc = c;
      fork
        post_carrier(cc, horizon);
      join_none
    end
    fork
      next_bank();
    join_none

    env.wait_until(p + length);
    env.finish(p, p + length);
    check_events();
    env.summary("crand");
  endtask

  // Doorbells in ring order; a timed event waits for its own cycle and holds
  // back every later descriptor of its carrier
  task post_carrier(int c, longint horizon);
    for (int i = 0; i < env.model.syms[c].size(); i++) begin
      tba_sym s = env.model.syms[c][i];
      int     e = -1;
      if (env.sw.stop) return;
      if (!s.tx || s.start >= horizon) continue;
      for (int k = 0; k < stim.n_events; k++) if (stim.sym[k] == s) e = k;
      if (e >= 0) begin
        stim.desc[e] = env.desc_for(s);
        env.sw.post_at(stim.desc[e], stim.target[e]);
      end else env.sw.post(env.desc_for(s));
    end
  endtask

  task next_bank();
    bit [31:0] v;
    env.wait_until(env.model.frame_start(0) + stim.commit_delay);
    env.sw.write_bank(banks[1]);
    env.sw.commit();
    $display("[crand] second bank written and committed by cycle %0d", env.ctl.cycle);
    env.wait_until(env.model.frame_start(1) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD + 100);
    env.bus.rd(tba_pkg::REG_STATUS, v);
    if (v[1]) env.error("commit still pending after the frame boundary");
  endtask

  // Symbol and doorbell cycle of each event
  function void place_events();
    for (int i = 0; i < stim.n_events; i++) begin
      tba_sym list[$];
      foreach (env.model.syms[stim.car[i]][k]) begin
        tba_sym s = env.model.syms[stim.car[i]][k];
        if (s.frame == 0 && s.sf == stim.sf_of[i] && s.tx) list.push_back(s);
      end
      if (list.size() == 0) begin
        env.error($sformatf("event %0d: subframe %0d of carrier %0d sends nothing", i, stim.sf_of[i], stim.car[i]));
        continue;
      end
      stim.sym[i] = list[stim.sym_pick[i] % list.size()];
      stim.target[i] = stim.sym[i].deadline + stim.offset[i];
      $display("[crand] event %0d: carrier %0d sf %0d sym %0d, deadline %0d, doorbell at %0d", i, stim.car[i],
               stim.sym[i].sf, stim.sym[i].sym, stim.sym[i].deadline, stim.target[i]);
    end
  endfunction

  // SAMPLING POINT
  // Every drawn bank passes here once, before the run uses it.
  function void sample_cfg(tba_rand_cfg cfg, int frame);
    cfg.print($sformatf("[crand] frame %0d", frame));
    check_cfg(cfg, frame);
  endfunction

  // CONSTRAINT CHECKS
  // Each group is checked again from the drawn values, so that a constraint
  // that the solver drops or misreads fails the run.
  function void check_cfg(tba_rand_cfg cfg, int frame);
    longint    half = longint'(1) << 31;
    longint    rb_half = 3 * (longint'(1) << 20);
    longint    lim[2];
    longint    gap;
    longint    span;
    string     tag = $sformatf("frame %0d", frame);
    bit [19:0] w;

    a_timer : assert (cfg.desc_lead >= tba_pkg::DESC_LEAD_DEFAULT && cfg.desc_lead <= 32768 && cfg.sfn_init < 1024 &&
                      cfg.advance == tba_pkg::ADVANCE_MAX)
    else env.error($sformatf("%s: desc_lead %0d, sfn_init %0d", tag, cfg.desc_lead, cfg.sfn_init));

    a_rb : assert (cfg.n_rb[0] inside {6, 15, 25, 50, 75, 100} && cfg.n_rb[1] inside {6, 15, 25, 50, 75, 100})
    else env.error($sformatf("%s: RB counts %0d and %0d", tag, cfg.n_rb[0], cfg.n_rb[1]));

    for (int c = 0; c < 2; c++) lim[c] = half - rb_half * longint'(cfg.n_rb[c]);
    a_band : assert (cfg.nco_offset[0] <= lim[0] && cfg.nco_offset[0] >= -lim[0] &&
                     cfg.nco_offset[1] <= lim[1] && cfg.nco_offset[1] >= -lim[1] &&
                     cfg.nco[0] == cfg.nco_offset[0][31:0] && cfg.nco[1] == cfg.nco_offset[1][31:0])
    else env.error($sformatf("%s: offsets %0d and %0d outside %0d and %0d", tag, cfg.nco_offset[0], cfg.nco_offset[1],
                             lim[0], lim[1]));

    gap = cfg.nco_offset[1] - cfg.nco_offset[0];
    if (gap < 0) gap = -gap;
    span = rb_half * longint'(cfg.n_rb[0] + cfg.n_rb[1]);
    a_spacing : assert (gap >= span)
    else env.error($sformatf("%s: carriers %0d apart, their bands need %0d", tag, gap, span));

    case (cfg.placement)
      tba_rand_cfg::PLACE_FREE: ;
      tba_rand_cfg::PLACE_CLOSEST:
        a_closest : assert (gap == span)
        else env.error($sformatf("%s: closest spacing drawn, carriers %0d apart", tag, gap));
      tba_rand_cfg::PLACE_EDGE:
        a_edge : assert (at_edge(cfg, lim, cfg.edge_car, cfg.edge_high))
        else env.error($sformatf("%s: carrier %0d not at its edge", tag, cfg.edge_car));
      tba_rand_cfg::PLACE_BOTH_EDGES:
        a_both_edges : assert (at_edge(cfg, lim, 1, cfg.edge_high) && at_edge(cfg, lim, 0, !cfg.edge_high))
        else env.error($sformatf("%s: carriers not at both edges", tag));
      tba_rand_cfg::PLACE_CLOSEST_AT_EDGE:
        a_closest_at_edge : assert (gap == span && at_edge(cfg, lim, cfg.edge_car, cfg.edge_high))
        else env.error($sformatf("%s: closest spacing at an edge not met", tag));
      default: env.error($sformatf("%s: placement %0d", tag, cfg.placement));
    endcase

    for (int c = 0; c < 2; c++)
      a_cp : assert ((cfg.cp_mode[c] == tba_rand_cfg::CP_NORMAL && cfg.cp_mask[c] == 10'h000) ||
                     (cfg.cp_mode[c] == tba_rand_cfg::CP_EXTENDED && cfg.cp_mask[c] == 10'h3FF) ||
                     (cfg.cp_mode[c] == tba_rand_cfg::CP_MIXED && cfg.cp_mask[c] != 10'h000 &&
                      cfg.cp_mask[c] != 10'h3FF))
      else env.error($sformatf("%s: carrier %0d cp mode %0d mask %03h", tag, c, cfg.cp_mode[c], cfg.cp_mask[c]));

    w = cfg.tdd_word();
    a_tdd : assert (cfg.tdd_mode >= tba_rand_cfg::TDD_FDD && cfg.tdd_mode <= tba_rand_cfg::TDD_FREE &&
                    (cfg.tdd_mode != tba_rand_cfg::TDD_FDD || w == '0) &&
                    (cfg.tdd_mode == tba_rand_cfg::TDD_FDD || cfg.tdd_mode == tba_rand_cfg::TDD_FREE ||
                     w == pattern_bits(tba_rand_cfg::ul_dl_pattern(cfg.tdd_mode - 1))) &&
                    (cfg.tdd_mode != tba_rand_cfg::TDD_FREE || w == cfg.tdd_free) && w[1:0] inside {2'd0, 2'd1})
    else env.error($sformatf("%s: tdd mode %0d gives pattern %05h", tag, cfg.tdd_mode, w));

    a_special : assert (cfg.special_config inside {[0:3]} &&
                        cfg.dwpts_norm == dwpts_norm_of(cfg.special_config) &&
                        cfg.dwpts_ext == dwpts_ext_of(cfg.special_config))
    else env.error($sformatf("%s: special configuration %0d with DwPTS %0d and %0d", tag, cfg.special_config,
                             cfg.dwpts_norm, cfg.dwpts_ext));

    for (int c = 0; c < 2; c++) begin
      bit table_ok = 1;
      for (int i = 0; i < 64; i++) begin
        real x = (i + 0.5) / (cfg.win_len[c] == 0 ? 1 : cfg.win_len[c]);
        real s = $sin(3.141592653589793 * x / 2.0);
        int  want = cfg.win_linear[c] ? $rtoi(32768.0 * x + 0.5) : $rtoi(32768.0 * s * s + 0.5);
        if (i >= cfg.win_len[c]) want = 0;
        if (cfg.win[c][i] != 16'(want)) table_ok = 0;
      end
      a_window : assert (cfg.win_len[c] <= 64 && table_ok)
      else env.error($sformatf("%s: carrier %0d window of %0d taps, table %s", tag, c, cfg.win_len[c],
                               tba_rand_cfg::word(table_ok, "right", "wrong")));
    end

    a_delay : assert (cfg.ant_delay[0] <= 63 && cfg.ant_delay[1] <= 63 && cfg.ant_delay[2] <= 63 &&
                      cfg.ant_delay[3] <= 63)
    else env.error($sformatf("%s: antenna delays %p", tag, cfg.ant_delay));

    foreach (cfg.gain[i])
      a_gain : assert (cfg.gain[i] >= 16'h4000 && cfg.gain[i] <= 16'h8000)
      else env.error($sformatf("%s: gain %0d is %04h", tag, i, cfg.gain[i]));

    a_derived : assert (cfg.car_en[0] && cfg.car_en[1] && cfg.cfr_bypass == 2'b11 &&
                        cfg.fft_shift[0] == tba_cfg::shift_for(cfg.n_rb[0]) &&
                        cfg.fft_shift[1] == tba_cfg::shift_for(cfg.n_rb[1]))
    else env.error($sformatf("%s: enables, CFR bypass or IFFT shifts not as drawn", tag));

    if (cfg.prev != null) begin
      tba_rand_cfg b = cfg.prev;
      a_keep : assert (cfg.desc_lead == b.desc_lead && cfg.sfn_init == b.sfn_init && cfg.advance == b.advance &&
                       (!cfg.keep_carriers || (cfg.n_rb == b.n_rb && cfg.nco == b.nco)) &&
                       (!cfg.keep_cp || cfg.cp_mask == b.cp_mask) &&
                       (!cfg.keep_tdd || (cfg.tdd == b.tdd && cfg.dwpts_norm == b.dwpts_norm &&
                                          cfg.dwpts_ext == b.dwpts_ext)) &&
                       (!cfg.keep_window || (cfg.win_len == b.win_len && cfg.win == b.win)) &&
                       (!cfg.keep_delay || cfg.ant_delay == b.ant_delay) && (!cfg.keep_gain || cfg.gain == b.gain))
      else env.error($sformatf("%s: a group marked as kept changed", tag));
    end
  endfunction

  function bit at_edge(tba_rand_cfg cfg, longint lim[2], int c, bit high);
    return cfg.nco_offset[c] == (high ? lim[c] : -lim[c]);
  endfunction

  static function bit [19:0] pattern_bits(string letters);
    bit [19:0] w = '0;
    for (int sf = 0; sf < 10; sf++)
      w[2*sf+:2] = (letters.getc(sf) == "S") ? 2'd1 : (letters.getc(sf) == "U") ? 2'd2 : 2'd0;
    return w;
  endfunction

  // Special subframe configurations 0 to 3, DwPTS in Ts
  static function int unsigned dwpts_norm_of(int k);
    case (k)
      0: return 6592;
      1: return 19760;
      2: return 21952;
      default: return 24144;
    endcase
  endfunction

  static function int unsigned dwpts_ext_of(int k);
    case (k)
      0: return 7680;
      1: return 20480;
      2: return 23040;
      default: return 25600;
    endcase
  endfunction

  function void check_knobs();
    a_latency : assert (knobs.lat_min >= 20 && knobs.lat_min <= knobs.lat_max && knobs.lat_max <= 983 &&
                        knobs.spike_pct >= 0 && knobs.spike_pct <= 10)
    else env.error($sformatf("DDR latency %0d to %0d, spikes %0d %%", knobs.lat_min, knobs.lat_max, knobs.spike_pct));
    a_backpressure : assert (knobs.ready_pct >= 30 && knobs.ready_pct <= 100 && knobs.gap_pct >= 0 &&
                             knobs.gap_pct <= 40 && knobs.b_lat_max >= 2 && knobs.b_lat_max <= 200)
    else env.error($sformatf("DDR ready %0d %%, gaps %0d %%, B wait up to %0d", knobs.ready_pct, knobs.gap_pct,
                             knobs.b_lat_max));
  endfunction

  function void check_stim();
    a_ring : assert (stim.ring_size >= 4 && stim.ring_size <= 64)
    else env.error($sformatf("ring size %0d", stim.ring_size));
    a_commit : assert (stim.commit_delay >= 20000 && stim.commit_delay <= 4_700_000)
    else env.error($sformatf("bank written %0d cycles into the frame", stim.commit_delay));
    for (int i = 0; i < stim.n_events; i++) begin
      bit offset_ok;
      case (stim.kind[i])
        tba_stim::AT_DEADLINE: offset_ok = stim.offset[i] == 0;
        tba_stim::JUST_LATE: offset_ok = stim.offset[i] >= 1 && stim.offset[i] <= 3;
        tba_stim::LATE: offset_ok = stim.offset[i] >= 4 && stim.offset[i] <= 8000;
        tba_stim::JUST_EARLY: offset_ok = stim.offset[i] >= -3 && stim.offset[i] <= -1;
        tba_stim::EARLY: offset_ok = stim.offset[i] >= -8000 && stim.offset[i] <= -4;
        default: offset_ok = 0;
      endcase
      a_event : assert (offset_ok && stim.sf_of[i] >= 0 && stim.sf_of[i] <= 9 && stim.tx_sf[stim.sf_of[i]] &&
                        (i == 0 || stim.sf_of[i] > stim.sf_of[i-1]))
      else env.error($sformatf("event %0d: subframe %0d, %s with offset %0d", i, stim.sf_of[i],
                               tba_stim::kind_name(stim.kind[i]), stim.offset[i]));
    end
  endfunction

  // Each timed doorbell took effect in its cycle, and the model reads it as
  // drawn: served up to the deadline, missing symbol and late descriptor after it.
  function void check_events();
    for (int i = 0; i < stim.n_events; i++) begin
      tba_desc d = stim.desc[i];
      tba_sym  s = stim.sym[i];
      bit      late = stim.offset[i] > 0;
      if (d == null || s == null) begin
        env.error($sformatf("event %0d was never posted", i));
        continue;
      end
      a_doorbell : assert (d.visible == stim.target[i])
      else env.error($sformatf("event %0d: doorbell took effect at %0d, drawn for %0d", i, d.visible, stim.target[i]));
      a_outcome : assert (late ? (s.desc == null && s.why == "missing descriptor" && d.used &&
                                  d.exp_code == tba_pkg::DSTAT_LATE) :
                                 (s.desc == d && d.exp_code == tba_pkg::DSTAT_DONE))
      else env.error($sformatf("event %0d: sf %0d sym %0d %s, model gives code %0d (%s)", i, s.sf, s.sym,
                               tba_stim::kind_name(stim.kind[i]), d.exp_code, s.why));
      $display("[crand] event %0d: doorbell at deadline %s%0d, descriptor status %0d, symbol %s", i,
               tba_rand_cfg::word(stim.offset[i] >= 0, "+", ""), stim.offset[i], d.exp_code,
               tba_rand_cfg::word(s.desc == d, "served", s.why));
    end
  endfunction
endclass
