class tba_timing_tests;
  tba_env   env;
  tba_tests tests;
  longint   post_lead_max = 1_000_000;  // longest lead of a doorbell before its deadline
  longint   post_lead_min = 1_500;      // shortest, well above one contended doorbell write
  int       n_posted_late;
  longint   least_lead = 1 << 40;

  function new(tba_env env, tba_tests tests);
    this.env = env;
    this.tests = tests;
  endfunction

  // Lead of one doorbell: a quarter close to the deadline, the rest anywhere up to the maximum
  function longint post_lead();
    if ($urandom_range(3) == 0) return $urandom_range(6_000, post_lead_min);
    return $urandom_range(post_lead_max, 6_000);
  endfunction

  // DESCRIPTOR POSTING
  // Posts carrier c's descriptors in ring order, each at a random time before its
  // deadline. A draw earlier than the previous post is moved up to it, because a
  // ring is filled in order.
  task post_random(int c, longint horizon);
    longint at = 0;
    for (int i = 0; i < env.model.syms[c].size(); i++) begin
      tba_sym  s = env.model.syms[c][i];
      tba_desc d;
      longint  t;
      if (env.sw.stop) return;
      if (!s.tx || s.start >= horizon) continue;
      t = s.deadline - post_lead();
      if (t > at) at = t;
      env.wait_until(at);
      d = env.desc_for(s);
      env.sw.post(d);
      if (d.visible < 0 || d.visible > s.deadline) n_posted_late++;
      else if (s.deadline - d.visible < least_lead) least_lead = s.deadline - d.visible;
    end
  endtask

  // Frame banks of the run: bank 0 is cfg, each later frame draws new CP masks
  function void cp_banks(tba_cfg cfg, int n_frames, ref tba_cfg banks[$]);
    banks.delete();
    banks.push_back(cfg);
    for (int f = 1; f <= n_frames; f++) begin
      tba_cfg b = cfg.copy();
      for (int c = 0; c < 2; c++) b.cp_mask[c] = 10'($urandom);
      banks.push_back(b);
    end
  endfunction

  // Writes the CP masks of frame f after the commit of frame f - 1, for every
  // frame whose commit cut-off falls inside the run
  task commit_banks(tba_cfg banks[$], longint stop_at);
    for (int f = 1; f < banks.size(); f++) begin
      if (env.model.frame_start(f) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD > stop_at - 2000) break;
      env.wait_until(env.model.frame_start(f - 1) + 20000);
      for (int c = 0; c < 2; c++)
        env.bus.wr(tba_pkg::REG_CAR_BASE + 12'(c) * tba_pkg::REG_CAR_STRIDE + tba_pkg::CAR_CP_MASK,
                   {22'd0, banks[f].cp_mask[c]});
      env.sw.commit();
    end
  endtask

  // Symbols each stream sends that start in [from, to) on every antenna
  function void count_streams(longint from, longint to, output int n[2][4]);
    for (int c = 0; c < 2; c++)
      for (int a = 0; a < 4; a++) begin
        n[c][a] = 0;
        foreach (env.model.syms[c][i]) begin
          tba_sym s = env.model.syms[c][i];
          longint st = env.model.dac_start(s, a);
          if (s.tx && st >= from && st + 16 * s.gate_len <= to) n[c][a]++;
        end
      end
  endfunction

  // FULL LOAD
  // FDD, 100 RBs on both carriers and every gain non-zero, so all eight streams
  // send every symbol. CFR is bypassed, both carriers window with their own W,
  // antenna delays are random and every frame draws new CP masks. Runs up to
  // two million cycles keep every sample and write one capture at the end,
  // longer ones hand their samples to the stream checker in pieces.
  task full_load(tba_cfg cfg);
    int     n_frames = 20;
    longint p;
    longint length;
    longint first_start;
    tba_cfg banks[$];
    int     n_sym[2][4];
    bit     on_the_fly;
    string  names[7] = '{"missing_desc", "late_desc", "invalid_desc", "grid_late", "bus_err",
                         "late_sym", "pulse_err"};
    void'($value$plusargs("frames=%d", n_frames));

    // settings
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{100, 100};
    cfg.fft_shift = '{tba_cfg::shift_for(100), tba_cfg::shift_for(100)};
    cfg.nco[0] = 32'hEC00_0000;
    cfg.nco[1] = 32'h1400_0000;
    for (int c = 0; c < 2; c++) begin
      cfg.cp_mask[c] = 10'($urandom);
      // subframes 0 and 1 differ in CP type, so that even a short run changes it
      cfg.cp_mask[c][1] = !cfg.cp_mask[c][0];
      cfg.set_window(c, $urandom_range(64, 1));
      for (int a = 0; a < 4; a++) cfg.gain[2*a+c] = 16'($urandom_range(16'h8000, 16'h5000));
    end
    foreach (cfg.ant_delay[a]) cfg.ant_delay[a] = $urandom_range(63);
    cfg.cfr_bypass = 2'b11;
    cp_banks(cfg, n_frames, banks);
    length = tests.cycles(longint'(tba_pkg::FRAME_CYC) - cfg.advance +
                          longint'(n_frames) * tba_pkg::FRAME_CYC + 40000);
    on_the_fly = length > 2_000_000;
    if (on_the_fly) env.capture_dir = "";
    $display("[test] full load: W %0d and %0d, antenna delays %0d %0d %0d %0d, CP masks %b %b",
             cfg.win_len[0], cfg.win_len[1], cfg.ant_delay[0], cfg.ant_delay[1], cfg.ant_delay[2],
             cfg.ant_delay[3], cfg.cp_mask[0], cfg.cp_mask[1]);

    // lock and traffic
    env.sw.write_config(cfg);
    env.sw.commit();
    env.sw.setup_ring(0, 40'h80_0000_1000, 64);
    env.sw.setup_ring(1, 40'h80_0001_1000, 64);
    p = env.ctl.cycle + 400;
    $display("[test] lock pulse at %0d, run of %0d cycles", p, length);
    env.plan(cfg, p, p + length);
    env.model.banks = banks;
    env.model.build(p + length);
    first_start = env.model.frame_start(0);
    for (int c = 0; c < 2; c++) begin
      automatic int cc = c;
      fork
        post_random(cc, p + length + 100000);
      join_none
    end
    env.pulse.start(p);
    fork
      commit_banks(banks, p + length);
    join_none

    // checks
    if (on_the_fly) env.stream_check(p + length);
    env.wait_until(p + length);
    for (int c = 0; c < 2; c++) env.model.match(env.all_descs(c), c);
    for (int i = 0; i < 7; i++)
      if (env.model.cnt[i] != 0)
        env.error($sformatf("the stimulus itself causes %0d %s events", env.model.cnt[i], names[i]));
    if (n_posted_late != 0) env.error($sformatf("%0d doorbells after their deadline", n_posted_late));
    for (int c = 0; c < 2; c++)
      foreach (env.model.syms[c][i]) begin
        tba_sym s = env.model.syms[c][i];
        if (s.tx && s.deadline < p + length && s.desc == null)
          env.error($sformatf("car %0d sf %0d sym %0d of frame %0d has no descriptor (%s)", c, s.sf, s.sym,
                              s.frame, s.why));
      end
    env.finish(p, p + length, 1, '{default: 0}, !on_the_fly);
    count_streams(first_start, p + length, n_sym);
    for (int c = 0; c < 2; c++)
      $display("[test] carrier %0d: symbols on antennas 0 to 3: %0d %0d %0d %0d", c, n_sym[c][0],
               n_sym[c][1], n_sym[c][2], n_sym[c][3]);
    $display("[test] %0d frames over %0d cycles from the lock, least doorbell lead %0d cycles",
             n_frames, length, least_lead);
    env.summary("full_load");
  endtask
endclass
