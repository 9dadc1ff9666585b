typedef bit [31:0] tba_word_q[$];
typedef class tba_fh_tests;

// Spoils chosen frames of the traffic the unit sends
class tba_fh_inject extends tba_fh_hook;
  tba_fh_tests tests;

  function new(tba_fh_tests tests);
    this.tests = tests;
  endfunction

  virtual function void shape(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
    tests.shape(du, x, frames);
  endfunction
endclass

class tba_fh_tests extends tba_test_base;
  tba_fh_env fenv;
  string     name;
  longint    p;

  function new(tba_fh_env env);
    super.new(env);
    fenv = env;
  endfunction

  // SETTINGS
  function tba_cfg base_cfg();
    tba_cfg c = new();
    c.sfn_init = $urandom_range(1023);
    void'($value$plusargs("sfn_init=%d", c.sfn_init));
    return c;
  endfunction

  function tba_fh_cfg base_fcfg();
    tba_fh_cfg c = new();
    bit [15:0] base = 16'($urandom) & 16'hFF00;
    c.enable = 1;
    c.mac = {8'h02, 40'({$urandom, $urandom})};
    c.vlan = 12'($urandom_range(4094, 1));
    c.comp_hdr = 1;
    c.comp_width = 4'd9;
    c.comp_meth = 4'd1;
    for (int s = 0; s < 8; s++) begin
      c.eaxc[s] = base | 16'(s << 4) | 16'($urandom_range(15));
      c.eaxc_valid[s] = 1;
    end
    return c;
  endfunction

  // Draws the stream clock among the choices unless +fh_mhz names it
  function void pick_clock(real choices[$]);
    real mhz = choices[$urandom_range(choices.size() - 1)];
    void'($value$plusargs("fh_mhz=%f", mhz));
    fenv.drv.set_clock(mhz);
    fenv.du.fh_mhz = mhz;
    fenv.drv.line_gaps = mhz > 390.7;
    $display("[test] stream clock %0.3f MHz, phase %0.3f ns", mhz, fenv.drv.vif.phase_ns);
  endfunction

  // Configures the block and the page, and locks at a pulse 400 cycles on
  task epoch(tba_cfg cfg, tba_fh_cfg fcfg, longint len);
    env.sw.write_config(cfg);
    env.bus.wr(tba_pkg::REG_IRQ_ENABLE, 32'h0001_8000);
    env.sw.commit();
    fenv.fh_write_cfg(fcfg);
    fenv.pair_du(fcfg);
    p = env.ctl.cycle + 400;
    $display("[test] programmed at %0d, lock pulse at %0d, run of %0d cycles", env.ctl.cycle, p, len);
    fenv.plan(cfg, p, p + len);
    env.pulse.start(p);
  endtask

  // The unit sends every symbol of the carriers that are on and sealed before the end
  task traffic(longint len, bit car_on[2] = '{1, 1}, longint seal_from = 0);
    automatic bit on[2] = car_on;
    automatic longint from = seal_from;
    automatic longint to = p + len + 40000;
    fork
      fenv.du.run(env.model, from, to, on);
    join_none
  endtask

  task finish(longint len, int cnt_offset[14] = '{default: 0});
    env.wait_until(p + len);
    fenv.fh_check(cnt_offset);
    env.finish(p, p + len);
    env.summary(name);
  endtask

  // Counters that the stimulus itself must leave at zero
  function void expect_clean();
    for (int i = 2; i < 14; i++) begin
      if (fenv.fhm.cnt[i] != 0)
        env.error($sformatf("the stimulus itself gives %0d %s", fenv.fhm.cnt[i], fenv.fhm.names[i]));
    end
  endfunction

  task run(string test_name);
    tba_cfg    cfg = base_cfg();
    tba_fh_cfg fcfg = base_fcfg();
    name = test_name;
    $display("[test] %s", name);
    env.reset_and_access();
    repeat (8) @(negedge env.ctl.clk);
    case (name)
      "smoke": smoke(cfg, fcfg);
      "full": full(cfg, fcfg);
      "full_load": full_load(cfg, fcfg);
      "err_frame": err_frame(cfg, fcfg);
      "err_section": err_section(cfg, fcfg);
      "err_time": err_time(cfg, fcfg);
      "overflow": overflow(cfg, fcfg);
      "disable": disable_mid(cfg, fcfg);
      "resets": resets(cfg, fcfg);
      "bringup": bringup(cfg, fcfg);
      "seal_cut": seal_cut(cfg, fcfg);
      "tdd": tdd(cfg, fcfg);
      "sched_only": sched_only(cfg, fcfg);
      "min_frames": min_frames(cfg, fcfg);
      "reset_on_cadence": reset_on_cadence(cfg, fcfg);
      "regmap": begin
        tba_fh_regmap t = new(fenv);
        t.run(name);
      end
      default: begin
        env.error({"unknown test ", name});
        env.summary(name);
      end
    endcase
  endtask

  // HOOK
  // Tests that spoil frames set shape_kind; shape() is called for every carrier
  // symbol the unit plans
  string  shape_kind = "";
  int     shape_count;
  tba_sym last_sym[2];

  function void shape(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
    case (shape_kind)
      "err_frame": shape_err_frame(du, x, frames);
      "err_section": shape_err_section(du, x, frames);
      "err_time": shape_err_time(du, x, frames);
      "tdd": shape_tdd(du, x, frames);
      "hold": shape_hold(du, x, frames);
      "back_to_back": du.t0_next = tba_fh_model::out_time(x) - tba_fh_model::WIN_OPEN + 50;
      default: ;
    endcase
    last_sym[x.car] = x;
  endfunction

  // RUNS UNDER ONE SUBFRAME
  // One carrier or both, mixed BFP and uncompressed sections, eAxC IDs matched under a mask
  task smoke(tba_cfg cfg, tba_fh_cfg fcfg);
    pick_clock('{156.25, 390.625, 402.84});
    cfg.car_en = '{1, $urandom_range(1)};
    cfg.n_rb[1] = 25;
    cfg.fft_shift[1] = tba_cfg::shift_for(25);
    for (int c = 0; c < 2; c++) cfg.nco[c] = $urandom_range(32'h6000_0000) - 32'h3000_0000;
    fcfg.eaxc_mask = 16'hFFF0;
    length = cycles(200000);
    epoch(cfg, fcfg, length);
    for (int s = 0; s < 8; s++) fenv.du.eaxc[s] = fcfg.eaxc[s] ^ 16'($urandom_range(15));
    fenv.du.bfp_mode = 2;
    fenv.du.exp_sweep = 1;
    fenv.du.ant_mode = '{0, 1, 2, 0};
    fenv.du.max_len = '{1500};
    traffic(length, cfg.car_en);
    finish(length);
  endtask

  // 100 RBs on both carriers, both CP types, random QAM orders, BFP and uncompressed
  task full(tba_cfg cfg, tba_fh_cfg fcfg);
    pick_clock('{390.625, 402.84});
    cfg.car_en = '{1, 1};
    cfg.cp_mask[0] = 10'b00_0000_0001;
    cfg.cp_mask[1] = 10'b00_0000_0000;
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    cfg.set_window(1, 32);
    env.sw.mod_order = 0;
    length = cycles(300000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 2;
    fenv.du.vlan_tag = $urandom_range(1);
    traffic(length);
    finish(length);
  endtask

  // FULL LOAD
  // All eight streams, 100 RBs, every symbol sent at a random time in its window
  // in frames of up to 1,500 or 9,000 bytes; every counter but the totals stays 0
  task full_load(tba_cfg cfg, tba_fh_cfg fcfg);
    int     n_frames = 0;
    longint first_start;
    bit     on_the_fly;
    real    mhz = 390.625;
    void'($value$plusargs("frames=%d", n_frames));
    void'($value$plusargs("fh_mhz=%f", mhz));
    pick_clock('{mhz});
    cfg.car_en = '{1, 1};
    cfg.nco[0] = 32'hEC00_0000;
    cfg.nco[1] = 32'h1400_0000;
    for (int c = 0; c < 2; c++) begin
      cfg.cp_mask[c] = 10'($urandom);
      cfg.cp_mask[c][1] = !cfg.cp_mask[c][0];
      cfg.set_window(c, $urandom_range(64, 1));
      for (int a = 0; a < 4; a++) cfg.gain[2*a+c] = 16'($urandom_range(16'h8000, 16'h5000));
    end
    foreach (cfg.ant_delay[a]) cfg.ant_delay[a] = $urandom_range(63);
    if ($test$plusargs("tdd")) tdd_pattern(cfg);
    length = cycles(n_frames > 0 ? longint'(tba_pkg::FRAME_CYC) - cfg.advance +
                                   longint'(n_frames) * tba_pkg::FRAME_CYC + 40000 : 1_000_000);
    on_the_fly = length > 2_000_000;
    if (on_the_fly) env.capture_dir = "";
    epoch(cfg, fcfg, length);
    if (n_frames > 0) begin
      tba_cfg banks[$];
      banks.push_back(cfg);
      for (int f = 1; f <= n_frames; f++) begin
        tba_cfg b = cfg.copy();
        for (int c = 0; c < 2; c++) b.cp_mask[c] = 10'($urandom);
        if ($test$plusargs("tdd")) begin
          b.dwpts_norm = dwpts_norm_list[$urandom_range(3)];
          b.dwpts_ext = dwpts_ext_list[$urandom_range(3)];
        end
        // +rb_change: carrier 1 switches between 100 and 50 RBs at every commit
        if ($test$plusargs("rb_change")) begin
          b.n_rb[1] = (f % 2) ? 50 : 100;
          b.fft_shift[1] = tba_cfg::shift_for(b.n_rb[1]);
        end
        banks.push_back(b);
      end
      env.model.banks = banks;
      env.model.build(p + length);
      fork
        commit_banks(banks, p + length);
      join_none
    end
    first_start = env.model.frame_start(0);
    fenv.du.bfp_mode = (mhz < 200.0) ? 1 : 2;
    fenv.du.max_len = '{1500, 9000};
    fenv.du.gaps_pct = 0;
    traffic(length);
    if (on_the_fly) env.stream_check(p + length);
    env.wait_until(p + length);
    fenv.fh_check();
    expect_clean();
    for (int c = 0; c < 2; c++)
      foreach (env.model.syms[c][i]) begin
        tba_sym s = env.model.syms[c][i];
        if (s.tx && s.start < p + length && s.desc == null)
          env.error($sformatf("car %0d sf %0d sym %0d of frame %0d was not settled", c, s.sf, s.sym, s.frame));
      end
    env.finish(p, p + length, 1, '{default: 0}, !on_the_fly);
    $display("[test] %0d frames over %0d cycles from the lock, %0d stream frames sent", n_frames, length,
             fenv.drv.sent.size());
    env.summary(name);
  endtask

  int dwpts_norm_list[4] = '{6592, 19760, 21952, 24144};
  int dwpts_ext_list[4] = '{7680, 20480, 23040, 25600};

  function void tdd_pattern(tba_cfg cfg);
    cfg.tdd = '{2'd0, 2'd1, 2'd2, 2'd2, 2'd0, 2'd0, 2'd1, 2'd2, 2'd2, 2'd0};
    cfg.dwpts_norm = dwpts_norm_list[$urandom_range(3)];
    cfg.dwpts_ext = dwpts_ext_list[$urandom_range(3)];
  endfunction

  // Writes frame f's CP masks and DwPTS after the commit of frame f - 1
  task commit_banks(tba_cfg banks[$], longint stop_at);
    for (int f = 1; f < banks.size(); f++) begin
      if (env.model.frame_start(f) - tba_pkg::L_OUT - tba_pkg::LOOKAHEAD > stop_at - 2000) break;
      env.wait_until(env.model.frame_start(f - 1) + 20000);
      for (int c = 0; c < 2; c++)
        env.bus.wr(tba_pkg::REG_CAR_BASE + 12'(c) * tba_pkg::REG_CAR_STRIDE + tba_pkg::CAR_CP_MASK,
                   {22'd0, banks[f].cp_mask[c]});
      for (int c = 0; c < 2; c++) begin
        bit [11:0] base = tba_pkg::REG_CAR_BASE + 12'(c) * tba_pkg::REG_CAR_STRIDE;
        env.bus.wr(base + tba_pkg::CAR_CTRL, {17'd0, 7'(banks[f].n_rb[c]), 7'd0, banks[f].car_en[c]});
        env.bus.wr(base + tba_pkg::CAR_FFT_SHIFT, {21'd0, banks[f].fft_shift[c]});
      end
      env.bus.wr(tba_pkg::REG_DWPTS_NORM, banks[f].dwpts_norm);
      env.bus.wr(tba_pkg::REG_DWPTS_EXT, banks[f].dwpts_ext);
      env.sw.commit();
    end
  endtask

  // FRAME ERRORS
  // Each planned carrier-0 symbol gets one spoiled frame of the next kind of the
  // list, for a random stream, sent ahead of the symbol's good frames. Kinds
  // decided before the timing step need no timing, the section kinds go in the
  // window. MAC and VLAN checks are on, so every good frame is vlan_tagged.
  string err_kinds[$] = '{"tuser", "keep_mid", "keep_last", "short", "p_more", "pad", "p_small", "huge",
                          "mac", "vlan_id", "untagged", "ethertype", "two_tags", "eaxc", "revision",
                          "c_bit", "msg_type", "e_bit", "subseq", "dir", "pver", "filter", "subframe",
                          "slot", "symbol", "sym_ext", "uplink", "dwpts", "car_off"};
  string sec_kinds[$] = '{"past", "tail", "rb", "sym_inc", "start", "count", "width", "meth", "exp8", "hdr_width",
                          "zero_count_past"};

  task err_frame(tba_cfg cfg, tba_fh_cfg fcfg);
    pick_clock('{156.25, 390.625, 402.84});
    cfg.car_en = '{1, 0};
    cfg.n_rb = '{25, 25};
    cfg.fft_shift = '{tba_cfg::shift_for(25), tba_cfg::shift_for(25)};
    cfg.cp_mask[0] = 10'b00_0010_0000;
    cfg.tdd = '{2'd0, 2'd1, 2'd2, 2'd2, 2'd2, 2'd0, 2'd1, 2'd2, 2'd2, 2'd2};
    cfg.dwpts_norm = 6592;
    fcfg.mac_check = 1;
    fcfg.vlan_check = 1;
    length = cycles(340000);
    epoch(cfg, fcfg, length);
    fenv.du.vlan_tag = 1;
    fenv.du.bfp_mode = 2;
    fenv.du.max_len = '{1500};
    shape_kind = "err_frame";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    traffic(length, '{1, 0});
    finish(length);
    if (shape_count < err_kinds.size())
      env.error($sformatf("only %0d of %0d error kinds sent", shape_count, err_kinds.size()));
  endtask

  function void shape_err_frame(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
    int          s;
    tba_fh_frame f;
    string       k;
    for (int n = 0; n < 4 && shape_count < err_kinds.size(); n++) begin
      k = err_kinds[shape_count++];
      s = 2 * $urandom_range(3) + x.car;
      f = du.good_frame(s, x, $urandom_range(x.n_rb - 4), 4, $urandom_range(1));
      f.when = WHEN_ANY;
      case (k)
        "tuser": f.tuser = 1;
        "keep_mid": begin
          f.keep_fault = 1;
          f.sections[0] = du.new_section(0, 10, 0, x.n_rb, rand_grid(x));
        end
        "keep_last": f.keep_fault = 2;
        "short": f.cut_to = 16;
        "p_more": f.p_adjust = 2;
        "pad": f.pad_extra = 4;
        "p_small": begin
          f.sections.delete();
          f.mac_pad = 1;
        end
        "huge": begin
          // one section and a payload padded past 9,216 bytes with words that no section header can start
          f.sections.delete();
          f.sections.push_back(du.new_section(0, x.n_rb, 0, x.n_rb, rand_grid(x)));
          f.sections[0].num_field = x.n_rb;
          f.tail_bytes = tba_fh_pkg::MAX_FRAME_BYTES + 100 - f.payload_bytes() - f.e_off() - 4;
          f.tail_fill = 8'hFF;
        end
        "mac": f.dmac ^= 48'h10 << (8 * $urandom_range(5));
        "vlan_id": f.tci[11:0] ^= 12'h001;
        "untagged": f.vlan_tagged = 0;
        "ethertype": f.ethertype = 16'h88F7;
        "two_tags": f.second_tag = 1;
        "eaxc": begin
          f.pc_id = 16'hFFFF ^ du.eaxc[0];
          f.stream = -1;
        end
        "revision": f.revision = 4'd2;
        "c_bit": f.c_bit = 1;
        "msg_type": f.msg_type = 8'd2;
        "e_bit": f.e_bit = 0;
        "subseq": f.subseq = 7'd1;
        "dir": f.dir = 0;
        "pver": f.pver = 3'd2;
        "filter": f.filter = 4'd1;
        "subframe": f.sf = 4'd10;
        "slot": f.slot = 6'd1;
        "symbol": f.sym = 6'd14;
        "sym_ext": begin
          f.sf = 4'd5;
          f.sym = 6'd12;
        end
        "uplink": f.sf = 4'd3;
        "dwpts": begin
          f.sf = 4'd1;
          f.sym = 6'd4;
        end
        "car_off": begin
          f.pc_id = du.eaxc[s ^ 1];
          f.stream = s ^ 1;
        end
        default: ;
      endcase
      if (k == "huge" && f.payload_bytes() + f.e_off() + 4 <= tba_fh_pkg::MAX_FRAME_BYTES)
        $fatal(1, "huge frame too small");
      $display("[test] %s frame of stream %0d, %0d/%0d/%0d", k, f.stream, x.sfn % 256, x.sf, x.sym);
      f.build();
      frames.push_front(f);
    end
  endfunction

  function automatic void rand_grid_fill(tba_sym x, ref bit [31:0] g[$]);
    for (int i = 0; i < 12 * x.n_rb; i++) g.push_back(env.sw.qam(2 * $urandom_range(3, 1)));
  endfunction

  function tba_word_q rand_grid(tba_sym x);
    tba_word_q g;
    rand_grid_fill(x, g);
    return g;
  endfunction

  // SECTION ERRORS
  // Checked only in frames on time, so the spoiled frame goes first in the window
  task err_section(tba_cfg cfg, tba_fh_cfg fcfg);
    pick_clock('{156.25, 390.625, 402.84});
    cfg.car_en = '{1, 0};
    cfg.n_rb = '{50, 50};
    cfg.fft_shift = '{tba_cfg::shift_for(50), tba_cfg::shift_for(50)};
    length = cycles(250000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 2;
    shape_kind = "err_section";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    traffic(length, '{1, 0});
    finish(length);
    if (shape_count < sec_kinds.size())
      env.error($sformatf("only %0d of %0d section error kinds sent", shape_count, sec_kinds.size()));
  endtask

  function void shape_err_section(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
    for (int n = 0; n < 3 && shape_count < sec_kinds.size(); n++) begin
      string       k = sec_kinds[shape_count++];
      int          s = 2 * $urandom_range(3) + x.car;
      tba_fh_frame f = du.good_frame(s, x, 10, 6, 1);
      f.sections.push_front(du.new_section(0, 4, 0, x.n_rb, rand_grid(x)));
      f.sections[0].num_field = 4;
      case (k)
        "past": f.sections[1].num_field = 7;
        "tail": f.tail_bytes = $urandom_range(3, 1);
        "rb": f.sections[1].rb = 1;
        "sym_inc": f.sections[1].sym_inc = 1;
        "start": begin
          f.sections[1].start = x.n_rb;
          f.sections[1].num_field = 1;
        end
        "count": begin
          tba_word_q g = rand_grid(x);
          repeat (12) g.push_back(env.sw.qam(2));
          f.sections[1] = du.new_section(x.n_rb - 5, 6, 1, x.n_rb, g);
          f.sections[1].num_field = 6;
        end
        "width": f.sections[1].width = 4'd8;
        "meth": f.sections[1].meth = 4'd2;
        "exp8": f.sections[1].exp_force = 8;
        "hdr_width": begin
          f.sections[1].width = 4'd0;
          f.sections[1].meth = 4'd1;
        end
        "zero_count_past": begin
          f.sections[1].start = x.n_rb - 6;
          f.sections[1].num_field = 0;
          f.p_adjust = 0;
          f.tail_bytes = 0;
          void'(f.sections[1].raw.pop_back());
          f.sections[1].count = 5;
          f.sections[1].encode();
        end
        default: ;
      endcase
      $display("[test] section error %s in stream %0d, %0d/%0d/%0d", k, s, x.sfn % 256, x.sf, x.sym);
      f.build();
      frames.push_front(f);
    end
  endfunction

  // TIMING, SEQUENCE, DUPLICATES AND MISSING SYMBOLS
  // SFN_INIT is 255. Symbol by symbol of carrier 0: a SEQ_ID gap with frames
  // tagged frameId 0 and 254, duplicate PRBs inside a frame and
  // across frames, a whole stream symbol left out followed by early frames of
  // the next symbol, a copy of an old frame after its slot freed, frames early
  // before their symbol's record, and frames after their seal
  task err_time(tba_cfg cfg, tba_fh_cfg fcfg);
    pick_clock('{390.625, 402.84});
    cfg.sfn_init = 255;
    cfg.car_en = '{1, 0};
    cfg.n_rb = '{25, 25};
    cfg.fft_shift = '{tba_cfg::shift_for(25), tba_cfg::shift_for(25)};
    length = cycles(320000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 2;
    shape_kind = "err_time";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    traffic(length, '{1, 0});
    finish(length);
    if (shape_count < 7) env.error($sformatf("only %0d of 7 timing cases sent", shape_count));
  endtask

  tba_fh_frame   old_frame;
  tba_fh_section old_section;

  function tba_sym next_tx(tba_sym x, int n = 1);
    int k = 0;
    foreach (env.model.syms[x.car][i]) begin
      tba_sym s = env.model.syms[x.car][i];
      if (k > 0 && s.tx) begin
        if (k == n) return s;
        k++;
      end
      if (s == x) k = 1;
    end
    return null;
  endfunction

  function void shape_err_time(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
    int s = x.car + 2 * $urandom_range(3);
    tba_fh_frame f;
    longint t = tba_fh_model::out_time(x);
    case (shape_count++)
      0: begin
        // a frame duplicating its own PRBs
        f = du.good_frame(x.car + 2 * ((s / 2 + 1) % 4), x, 3, 5, 0);
        f.sections.push_back(du.new_section(5, 4, 1, x.n_rb, rand_grid(x)));
        f.sections[1].num_field = 4;
        f.build();
        frames.push_front(f);
        $display("[test] three duplicate PRBs in a frame of stream %0d", f.stream);
        // frameId order across the wrap: the run's symbols carry 255, so 0 is ahead and 254 behind
        for (int k = 0; k < 2; k++) begin
          f = du.good_frame(x.car + 2 * $urandom_range(3), x, 0, 4, k);
          f.frame_id = (k == 0) ? 8'd0 : 8'd254;
          f.when = (k == 0) ? WHEN_EARLY : WHEN_LATE;
          f.build();
          frames.push_front(f);
        end
      end
      1: begin
        // a SEQ_ID gap on one stream, and a frame whose PRBs the good frames send again
        foreach (frames[i])
          if (frames[i].stream == (s ^ 2)) begin
            frames[i].seq_skip = 5;
            break;
          end
        f = du.good_frame(s, x, 0, 10, 1);
        f.build();
        frames.push_front(f);
        old_frame = f;
        old_section = f.sections[0].clone();
        $display("[test] SEQ_ID gap on stream %0d, ten duplicate PRBs on stream %0d", s ^ 2, s);
      end
      2: begin
        // the stream sends nothing for x and the next symbol's frames before x's seal
        tba_sym      y = next_tx(x);
        tba_fh_frame keep[$];
        foreach (frames[i]) if (frames[i].stream != s) keep.push_back(frames[i]);
        frames = keep;
        f = du.good_frame(s, y, 0, y.n_rb, 1);
        f.when = WHEN_EARLY;
        f.not_before = tba_fh_model::seal_of(x) - 4000;
        f.build();
        du.drv.push(f);
        $display("[test] stream %0d sends nothing for sym %0d and an early frame of sym %0d", s, x.sym, y.sym);
      end
      3: begin
        // a copy of an old frame, after its slot freed
        tba_fh_frame c = du.new_frame(old_frame.stream, old_frame.target);
        c.sections.push_back(old_section);
        c.when = WHEN_LATE;
        c.not_before = t - tba_fh_model::WIN_OPEN + 20;
        c.build();
        du.drv.push(c);
        $display("[test] copy of an old frame of stream %0d", c.stream);
      end
      4: begin
        // frames of a symbol four ahead, before its record
        tba_sym y = next_tx(x, 4);
        for (int a = 0; a < 2; a++) begin
          f = du.good_frame(x.car + 2 * a, y, 0, 3, a);
          f.when = WHEN_EARLY;
          f.not_before = t - tba_fh_model::WIN_OPEN + 40 + a;
          f.build();
          du.drv.push(f);
        end
        $display("[test] two early frames for sym %0d", y.sym);
      end
      5: begin
        // frames of the previous symbol after its seal, one of them in x's window
        tba_sym y = last_sym[x.car];
        f = du.good_frame(s, y, 0, 3, 0);
        f.when = WHEN_LATE;
        f.not_before = tba_fh_model::seal_of(y) + 10;
        f.build();
        du.drv.push(f);
        f = du.good_frame(s, y, 3, 3, 1);
        f.when = WHEN_LATE;
        f.not_before = t - tba_fh_model::WIN_OPEN + 60;
        f.build();
        du.drv.push(f);
        $display("[test] two late frames of sym %0d on stream %0d", y.sym, s);
      end
      6: begin
        // a frame after the stream's symbol was completed by its good frames, sent first in the window
        tba_fh_frame keep[$];
        longint      at = t - tba_fh_model::WIN_OPEN + 100;
        foreach (frames[i])
          if (frames[i].stream != s) keep.push_back(frames[i]);
          else begin
            frames[i].not_before = at++;
            du.drv.push(frames[i]);
          end
        frames = keep;
        f = du.good_frame(s, x, 0, 2, 0);
        f.when = WHEN_LATE;
        f.not_before = t - tba_fh_model::WIN_OPEN + 6000;
        f.build();
        du.drv.push(f);
        $display("[test] a frame of stream %0d after its symbol is complete", s);
      end
      default: ;
    endcase
  endfunction

  // FIFO OVERFLOW
  // A 9,000-byte frame at 600 MHz with no gap overflows the FIFO; a good frame
  // of another stream follows at the line rate and commits
  task overflow(tba_cfg cfg, tba_fh_cfg fcfg);
    tba_fh_frame big;
    tba_fh_frame good;
    tba_sym      x;
    real         mhz;
    pick_clock('{390.625});
    cfg.car_en = '{1, 1};
    length = cycles(220000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 2;
    shape_kind = "hold";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    env.wait_until(p + 30000);
    hold_streams = '{4};
    traffic(length, '{1, 1});
    // the burst after the held symbol's other frames, then a good frame of stream 5
    held(env.ctl.cycle, x);
    env.wait_until(tba_fh_model::out_time(x) - tba_fh_model::WIN_OPEN + 5000);
    fenv.drv.hold = 1;
    fenv.drv.wait_idle(50);
    big = fenv.du.good_frame(2, x, 0, 100, 0);
    for (int k = 1; k < 4; k++) big.sections.push_back(fenv.du.new_section(0, 40, 0, x.n_rb, rand_grid(x)));
    foreach (big.sections[i]) big.sections[i].num_field = big.sections[i].count;
    big.overflow = 1;
    big.when = WHEN_ANY;
    big.not_before = 0;
    big.build();
    good = fenv.du.good_frame(4, x, 0, 8, 1);
    good.when = WHEN_ANY;
    good.not_before = 0;
    good.build();
    mhz = fenv.du.fh_mhz;
    fenv.drv.set_clock(600.0);
    fenv.drv.no_ifg = 1;
    fenv.drv.queue.push_front(good);
    fenv.drv.queue.push_front(big);
    fenv.drv.hold = 0;
    while (fenv.drv.cur != big) @(negedge env.ctl.clk);
    while (fenv.drv.cur == big) @(negedge env.ctl.clk);
    fenv.drv.set_clock(mhz);
    fenv.drv.no_ifg = 0;
    $display("[test] %0d-byte frame at 600 MHz from %0d to %0d", big.length(), big.first_cycle, big.last_cycle);
    finish(length);
  endtask

  // INGRESS DISABLED
  // ENABLE cleared in the middle of a long frame, a symbol's frames dropped
  // while it is clear, and set again; the frames after it commit. Then a
  // relock in the middle of another long frame.
  task disable_mid(tba_cfg cfg, tba_fh_cfg fcfg);
    tba_fh_frame long_frame;
    tba_sym      x;
    longint      effect;
    bit [1:0]    resp;
    pick_clock('{156.25});
    cfg.car_en = '{1, 0};
    length = cycles(260000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 2;
    traffic(length, '{1, 0});
    x = env.model.syms[0][3];
    env.wait_until(tba_fh_model::out_time(x) - tba_fh_model::WIN_OPEN - 12000);
    fenv.drv.hold = 1;
    fenv.drv.wait_idle(50);
    long_frame = fenv.du.good_frame(0, x, 0, 100, 0);
    long_frame.when = WHEN_ANY;
    long_frame.not_before = 0;
    long_frame.disabled_mid = 1;
    long_frame.build();
    fenv.drv.queue.push_front(long_frame);
    fenv.drv.hold = 0;
    while (long_frame.first_cycle < 0) @(negedge env.ctl.clk);
    env.wait_until(long_frame.first_cycle + 800);
    fenv.fh_wr(tba_fh_pkg::REG_FH_CTRL, fcfg.ctrl_word() & ~32'h1);
    if (long_frame.last_cycle >= 0 && long_frame.last_cycle < env.ctl.cycle + 400)
      env.error("the long frame ended too close to the disable");
    // x's frames come while the intake is off, so x is a zero symbol on every stream
    env.wait_until(tba_fh_model::out_time(x) - tba_fh_model::WIN_CLOSE + 200);
    fenv.fh_wr_quiet(tba_fh_pkg::REG_FH_CTRL, fcfg.ctrl_word());
    env.wait_until(p + length);
    fenv.fh_check();
    env.finish(p, p + length);
    relock_in_frame();
    env.summary(name);
  endtask

  // RELOCK IN A FRAME
  // CTRL.RELOCK comes in the middle of a long frame of stream 0, which then
  // counts in FH_RECEIVED alone. The flush clears every open symbol, so none
  // is sealed after it, and a frame of stream 2 sent once the flush is over
  // has no reference symbol and is early.
  task relock_in_frame();
    tba_fh_frame a;
    tba_fh_frame g;
    tba_sym      x = null;
    longint      r;
    bit [1:0]    resp;
    bit [31:0]   v;
    fenv.du.stop = 1;
    fenv.drv.hold = 1;
    fenv.drv.queue.delete();
    fenv.drv.wait_idle(100);

    // clear of every seal, for a tag of a symbol still to come
    forever begin
      bit clash = 0;
      x = null;
      foreach (env.model.syms[0][i]) begin
        tba_sym s = env.model.syms[0][i];
        longint sl = tba_fh_model::seal_of(s);
        if (s.tx && sl > env.ctl.cycle - 300 && sl < env.ctl.cycle + 4000) clash = 1;
        if (s.tx && x == null && sl > env.ctl.cycle + 4000) x = s;
      end
      if (!clash) break;
      repeat (500) @(negedge env.ctl.clk);
    end
    a = fenv.du.good_frame(0, x, 0, 100, 0);
    a.when = WHEN_ANY;
    a.gaps_pct = 30;
    a.not_before = 0;
    a.build();
    fenv.drv.queue.push_front(a);
    fenv.drv.hold = 0;
    while (a.first_cycle < 0) @(negedge env.ctl.clk);
    fenv.drv.hold = 1;
    env.wait_until(a.first_cycle + 300);
    env.bus.write(tba_pkg::REG_CTRL, 32'h2, resp, r);
    if (resp != 2'b00) env.error($sformatf("relock write answered %0d", resp));
    fenv.fhm.flushed_at = r;
    do begin
      env.bus.rd(tba_pkg::REG_STATUS, v);
    end while (v[2] && env.ctl.cycle < r + 20000);
    if (v[2]) env.error("relock flush still busy 20,000 cycles after the relock");
    fenv.fhm.flush_end = env.ctl.cycle;
    if (a.last_cycle >= 0 && a.last_cycle < r + 100)
      env.error($sformatf("the long frame ended in %0d, with the relock in %0d", a.last_cycle, r));
    $display("[test] relock in cycle %0d inside frame %0d (%0d to %0d), flush over by %0d", r, a.index,
             a.first_cycle, a.last_cycle, env.ctl.cycle);
    while (a.last_cycle < 0) @(negedge env.ctl.clk);
    env.wait_until(fenv.fhm.flush_end + tba_fh_model::CHECK_LAT + 100);

    g = fenv.du.good_frame(2, x, 0, 4, 1);
    g.when = WHEN_EARLY;
    send_now('{g});
    while (g.last_cycle < 0) @(negedge env.ctl.clk);
    fenv.fh_check();
  endtask
  // RESETS
  // Streams 0 and 1 send nothing in the shaped symbols; the test sends their frames itself
  int     hold_streams[$];
  tba_sym held_sym[$];

  function void shape_hold(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
    tba_fh_frame keep[$];
    int          left[$];
    bit          hit = 0;
    foreach (hold_streams[k])
      if (hold_streams[k] % 2 == x.car) hit = 1;
      else left.push_back(hold_streams[k]);
    if (!hit) return;
    foreach (frames[i]) begin
      bit drop = 0;
      foreach (hold_streams[k]) if (frames[i].stream == hold_streams[k]) drop = 1;
      if (!drop) keep.push_back(frames[i]);
    end
    // the shaped symbol's good frames go at the window's start, so that the port is free later
    du.t0_next = tba_fh_model::out_time(x) - tba_fh_model::WIN_OPEN + 60;
    frames = keep;
    if (x.car == 0 || held_sym.size() == 0 || held_sym[$].start != x.start) held_sym.push_back(x);
    hold_streams = left;
  endfunction

  // Waits for the port to fall idle and queues frames to go at once, in order
  task send_now(tba_fh_frame list[$]);
    fenv.drv.hold = 1;
    fenv.drv.wait_idle(40);
    for (int i = list.size() - 1; i >= 0; i--) begin
      list[i].not_before = 0;
      if (list[i].bytes.size() == 0) list[i].build();
      fenv.drv.queue.push_front(list[i]);
    end
    fenv.drv.hold = 0;
  endtask

  // A stream symbol the hook emptied, found by carrier and the cycle its window opens after
  task held(longint after, output tba_sym x);
    x = null;
    while (x == null) begin
      foreach (held_sym[i])
        if (tba_fh_model::out_time(held_sym[i]) - tba_fh_model::WIN_OPEN > after) begin
          x = held_sym[i];
          break;
        end
      if (x == null) @(negedge env.ctl.clk);
    end
  endtask

  // Each reset alone in the middle of a frame, each followed by a good frame of
  // another stream, and a frame in the first stream cycle after each reset ends,
  // which is dropped whole and not counted
  task resets(tba_cfg cfg, tba_fh_cfg fcfg);
    tba_fh_frame a;
    tba_fh_frame b;
    tba_fh_frame g;
    tba_sym      x;
    longint      t;
    pick_clock('{390.625, 402.84});
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{50, 50};
    cfg.fft_shift = '{tba_cfg::shift_for(50), tba_cfg::shift_for(50)};
    length = 160000;
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 2;
    shape_kind = "hold";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    hold_streams = '{0, 1};
    traffic(length);

    // stream reset in the middle of a frame of stream 0, then a frame of stream 1 that commits
    held(env.ctl.cycle, x);
    t = tba_fh_model::out_time(x);
    env.wait_until(t - tba_fh_model::WIN_OPEN + 3000);
    hold_streams = '{2, 4};
    a = fenv.du.good_frame(0, x, 0, 50, 0);
    b = fenv.du.good_frame(1, x, 10, 8, 1);
    send_now('{a});
    while (a.first_cycle < 0) @(negedge env.ctl.clk);
    env.wait_until(a.first_cycle + 150);
    fenv.drv.hold = 1;
    fenv.drv.reset_stream(10);
    repeat (60) @(negedge env.ctl.clk);
    send_now('{b});
    $display("[test] stream reset in frame %0d (sent %0d to %0d)", a.index, a.first_cycle, a.last_cycle);
    if (!a.cut_reset) env.error("the stream reset missed the frame");

    // stream reset with a short frame of stream 2 in the first cycle after it,
    // then a frame of stream 4 with a SEQ_ID jump. The stream reset keeps the
    // expected numbers, so the jump counts in FH_SEQUENCE.
    held(env.ctl.cycle, x);
    t = tba_fh_model::out_time(x);
    env.wait_until(t - tba_fh_model::WIN_OPEN + 3000);
    fenv.drv.hold = 1;
    fenv.drv.wait_idle(40);
    a = fenv.du.good_frame(2, x, 0, 4, 1);
    // the block never sees it, so stream 2 numbers on as if it had not been sent
    a.seq_auto = 0;
    a.seq = fenv.drv.seq[2];
    a.not_before = 0;
    a.build();
    g = fenv.du.good_frame(4, x, 0, 50, 1);
    g.seq_skip = 3;
    void'($value$plusargs("reset_seq_skip=%d", g.seq_skip));
    g.not_before = 0;
    g.build();
    fenv.drv.queue.push_front(g);
    fenv.drv.queue.push_front(a);
    fenv.drv.start_after_reset = 1;
    fenv.drv.hold = 0;
    fenv.drv.reset_stream(10);
    while (g.first_cycle < 0) @(negedge env.ctl.clk);
    fenv.drv.start_after_reset = 0;
    if (a.fh_since_reset != 0)
      env.error($sformatf("the frame of stream 2 started %0d stream cycles after the reset", a.fh_since_reset));
    $display("[test] stream reset: frame %0d in the first cycle after it, frame %0d %0d stream and %0d core cycles after it",
             a.index, g.index, g.fh_since_reset, g.core_since_reset);

    // counters and samples of the first lock
    env.wait_until(p + length);
    fenv.fh_check();
    env.sb.check(p, p + length);

    // core reset in the middle of a long frame, whose tail goes on after it
    fenv.du.stop = 1;
    fenv.drv.queue.delete();
    a = fenv.du.good_frame(4, x, 0, 50, 0);
    a.gaps_pct = 60;
    send_now('{a});
    while (a.first_cycle < 0) @(negedge env.ctl.clk);
    env.wait_until(a.first_cycle + 200);
    env.reset(16);
    if (!a.cut_core) env.error("the core reset missed the frame");
    if (a.last_cycle >= 0 && a.last_cycle < env.ctl.cycle + 100) env.error("the frame ended before the core reset did");
    fenv.drv.cfg = new();
    fenv.fcfg = fenv.drv.cfg;
    fenv.fhm.reset_counts();
    while (a.last_cycle < 0) @(negedge env.ctl.clk);
    $display("[test] core reset inside frame %0d (%0d to %0d)", a.index, a.first_cycle, a.last_cycle);

    // core reset with a short frame of stream 6 in the first stream cycle after
    // it, then a frame of stream 7, which is taken and, the intake being off
    // after the reset, counted in FH_RECEIVED alone
    fenv.drv.hold = 1;
    fenv.drv.wait_idle(40);
    b = fenv.du.good_frame(6, x, 0, 4, 1);
    b.not_before = 0;
    b.build();
    g = fenv.du.good_frame(7, x, 0, 4, 1);
    g.when = WHEN_ANY;
    g.not_before = 0;
    g.build();
    @(negedge env.ctl.clk);
    env.ctl.rst_n <= 1'b0;
    repeat (16) @(negedge env.ctl.clk);
    fenv.fhm.reset_counts();
    fenv.drv.queue.push_front(g);
    fenv.drv.queue.push_front(b);
    fenv.drv.hold = 0;
    fenv.drv.wait_core = 1;
    env.ctl.rst_n <= 1'b1;
    while (g.last_cycle < 0) @(negedge env.ctl.clk);
    if (b.fh_since_reset != 0)
      env.error($sformatf("the frame of stream 6 started %0d stream cycles after the core reset", b.fh_since_reset));
    $display("[test] core reset: frame %0d in the first cycle after it, frame %0d %0d stream and %0d core cycles after it",
             b.index, g.index, g.fh_since_reset, g.core_since_reset);

    // second lock with traffic on every stream
    fenv.du.stop = 0;
    fenv.du.hook = null;
    repeat (100) @(negedge env.ctl.clk);
    epoch(cfg, fcfg, 150000);
    length = 150000;
    traffic(length);
    finish(length);
  endtask

  // BRING-UP
  // Carrier 0 at full load from the lock; carrier 1 is enabled but its eAxC
  // entries are not valid until software writes new ones in the middle of the
  // run, and its unit starts then. Later the intake is disabled and enabled again.
  task bringup(tba_cfg cfg, tba_fh_cfg fcfg);
    longint   at;
    pick_clock('{390.625});
    cfg.car_en = '{1, 1};
    for (int s = 1; s < 8; s += 2) fcfg.eaxc_valid[s] = 0;
    length = cycles(400000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 2;
    traffic(length, '{1, 0});
    env.wait_until(p + 100000);
    for (int s = 1; s < 8; s += 2) begin
      fcfg.eaxc[s] = 16'hC000 | 16'(s);
      fenv.du.eaxc[s] = fcfg.eaxc[s];
      fenv.fh_wr_quiet(tba_fh_pkg::REG_FH_EAXC_BASE + 12'(4 * s), {15'd0, 1'b1, fcfg.eaxc[s]}, 200);
    end
    at = env.ctl.cycle;
    $display("[test] carrier 1 brought up by cycle %0d", at);
    traffic(length, '{0, 1}, at + tba_fh_model::WIN_OPEN + tba_fh_pkg::SEAL_LEAD);
    env.wait_until(p + 260000);
    fenv.fh_wr_quiet(tba_fh_pkg::REG_FH_CTRL, fcfg.ctrl_word() & ~32'h1, 200);
    env.wait_until(env.ctl.cycle + 30000);
    fenv.fh_wr_quiet(tba_fh_pkg::REG_FH_CTRL, fcfg.ctrl_word(), 200);
    finish(length);
  endtask

  // SEAL
  // A long frame of stream 0 whose header is checked before its symbol's seal
  // and whose last beat comes after it, first at 156.25 MHz, then at 390.625 MHz.
  // Stream 0 sends nothing else for those symbols, so they end as zero symbols.
  task seal_cut(tba_cfg cfg, tba_fh_cfg fcfg);
    real mhz[2] = '{156.25, 390.625};
    pick_clock('{156.25});
    cfg.car_en = '{1, 1};
    length = cycles(260000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = 1;
    shape_kind = "hold";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    hold_streams = '{0};
    traffic(length);
    for (int k = 0; k < 2; k++) begin
      tba_fh_frame a;
      tba_sym      x;
      longint      sl;
      if (k > 0) begin
        fenv.drv.hold = 1;
        fenv.drv.wait_idle(40);
        pick_clock('{mhz[k]});
        fenv.drv.hold = 0;
        hold_streams = '{0};
      end
      held(env.ctl.cycle, x);
      sl = tba_fh_model::seal_of(x);
      a = fenv.du.good_frame(0, x, 0, 100, 0);
      a.gaps_pct = 30;
      a.when = WHEN_SEAL_CUT;
      a.build();
      a.not_before = sl - (fenv.du.port_cycles(a.length(), 1) * 13) / 20;
      fenv.drv.push(a);
      while (a.last_cycle < 0) @(negedge env.ctl.clk);
      $display("[test] %0.3f MHz: frame %0d from %0d to %0d, seal at %0d", mhz[k], a.index, a.first_cycle,
               a.last_cycle, sl);
    end
    finish(length);
  endtask

  // TDD AND EXTENDED CP
  // Subframe 0 special with a short DwPTS, carrier 1 in extended CP; every
  // transmitted symbol is followed by a frame for the next symbol when that one
  // is past DwPTS, and carrier 1 gets a frame for symbol 12
  task tdd(tba_cfg cfg, tba_fh_cfg fcfg);
    pick_clock('{156.25, 390.625, 402.84});
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{75, 100};
    cfg.fft_shift = '{tba_cfg::shift_for(75), tba_cfg::shift_for(100)};
    cfg.tdd = '{2'd1, 2'd2, 2'd2, 2'd0, 2'd0, 2'd1, 2'd2, 2'd2, 2'd0, 2'd0};
    cfg.dwpts_norm = 13168;
    cfg.dwpts_ext = 12800;
    cfg.cp_mask = '{10'b00_0000_0000, 10'b00_0000_0001};
    cfg.set_window(0, 16);
    length = cycles(16 * 13168 + 100000);
    epoch(cfg, fcfg, length);
    fenv.du.bfp_mode = (fenv.du.fh_mhz < 200.0) ? 1 : 2;
    shape_kind = "tdd";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    traffic(length);
    finish(length);
  endtask

  function void shape_tdd(tba_fh_du du, tba_sym x, ref tba_fh_frame frames[$]);
    tba_fh_frame f;
    tba_sym      y = null;
    foreach (env.model.syms[x.car][i])
      if (env.model.syms[x.car][i] == x && i + 1 < env.model.syms[x.car].size()) y = env.model.syms[x.car][i+1];
    if (y != null && !y.tx && y.sf == x.sf) begin
      f = du.good_frame(x.car + 2 * $urandom_range(3), y, 0, 4, 1);
      f.when = WHEN_ANY;
      f.build();
      frames.push_back(f);
      $display("[test] frame for sym %0d of sf %0d on carrier %0d, past DwPTS", y.sym, y.sf, y.car);
    end
    if (x.car == 1 && x.sym == 3) begin
      f = du.good_frame(1 + 2 * $urandom_range(3), x, 0, 4, 1);
      f.sym = 6'd12;
      f.when = WHEN_ANY;
      f.build();
      frames.push_back(f);
      $display("[test] frame for sym 12 of an extended-CP subframe");
    end
  endfunction

  // SCHEDULED PRBS ONLY
  // The unit sends a random run of each stream symbol's RBs; the rest read zero
  task sched_only(tba_cfg cfg, tba_fh_cfg fcfg);
    pick_clock('{156.25, 390.625, 402.84});
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{100, 15};
    cfg.fft_shift = '{tba_cfg::shift_for(100), tba_cfg::shift_for(15)};
    length = cycles(200000);
    epoch(cfg, fcfg, length);
    fenv.du.sched_only = 1;
    fenv.du.bfp_mode = 2;
    fenv.du.comp_hdr = 1;
    traffic(length);
    finish(length);
  endtask

  // MINIMUM FRAMES
  // Both carriers at 100 RBs, every symbol sent as BFP frames of +prbs PRBs
  // with udCompHdr. One PRB makes the 60-byte minimum frame, 8 beats and 2
  // idle. The two carriers' frames of a symbol are mixed into one burst that
  // starts as the window opens and runs back to back at the minimum gap, at
  // the full rate of the stream clock. Every frame must commit.
  task min_frames(tba_cfg cfg, tba_fh_cfg fcfg);
    int     n_prb = 1;
    int     n_sym = 13;
    int     per_sym;
    int     n_pairs = 0;
    int     n_gap_bad = 0;
    int     n_beat_bad = 0;
    int     n_len_bad = 0;
    int     n_bursts = 1;
    int     n_sent;
    int     head = 14 + 4 + 8 + 4 + 2;  // Ethernet, eCPRI, O-RAN, section header and udCompHdr
    real    mhz = 390.625;
    bit     sym0_sent = 0;
    longint irq_at = -1;
    int     irq_frames;
    tba_fh_frame sent[$];
    void'($value$plusargs("prbs=%d", n_prb));
    void'($value$plusargs("symbols=%d", n_sym));
    void'($value$plusargs("fh_mhz=%f", mhz));
    if (n_prb < 1 || n_prb > 4 || n_sym < 0 || n_sym > 139) begin
      env.error($sformatf("+prbs=%0d or +symbols=%0d out of range", n_prb, n_sym));
      return;
    end
    pick_clock('{mhz});
    // the specified rate itself, with no slowing to 25 Gb/s on a faster clock
    fenv.drv.line_gaps = 0;
    cfg.car_en = '{1, 1};
    cfg.n_rb = '{100, 100};
    cfg.fft_shift = '{tba_cfg::shift_for(100), tba_cfg::shift_for(100)};
    cfg.nco[0] = 32'hEC00_0000;
    cfg.nco[1] = 32'h1400_0000;
    epoch(cfg, fcfg, 40000 * longint'(n_sym + 3) + 100000);

    // The run ends 10,000 cycles before the output time of symbol n_sym, after
    // its burst and before the next one, so symbols 0 to n_sym are sent whole.
    length = tba_fh_model::out_time(env.model.syms[0][n_sym]) - 10000 - p;
    length = cycles(length);
    $display("[test] frames of %0d PRB, symbols 0 to %0d, run of %0d cycles", n_prb, n_sym, length);
    fenv.du.bfp_mode = 1;
    fenv.du.comp_hdr = 1;
    fenv.du.vlan_tag = 0;
    fenv.du.max_len = '{head + n_prb * tba_fh_pkg::PRB_BYTES_BFP};
    fenv.du.max_sections = 1;
    fenv.du.random_cuts = 0;
    fenv.du.gaps_pct = 0;
    shape_kind = "back_to_back";
    begin
      tba_fh_inject h = new(this);
      fenv.du.hook = h;
    end
    traffic(length);

    // no interrupt is due, as nothing goes missing or overflows
    fork
      begin
        wait (env.ctl.irq === 1'b1);
        irq_at = env.ctl.cycle;
        irq_frames = fenv.drv.sent.size();
      end
    join_none
    env.wait_until(p + length);
    if (irq_at >= 0) $display("[test] o_irq high from cycle %0d, when %0d frames had started", irq_at, irq_frames);
    fenv.fh_check();
    expect_clean();
    if (irq_at >= 0) env.error($sformatf("o_irq high from cycle %0d", irq_at));

    // every frame on time, and the bursts as meant
    sent = fenv.drv.sent;
    n_sent = sent.size();
    per_sym = 8 * ((100 + n_prb - 1) / n_prb);
    if (fenv.fhm.cnt[tba_fh_pkg::FH_CNT_RECEIVED] != n_sent || fenv.fhm.cnt[tba_fh_pkg::FH_CNT_ON_TIME] != n_sent)
      env.error($sformatf("%0d frames sent, %0d received and %0d on time", n_sent,
                          fenv.fhm.cnt[tba_fh_pkg::FH_CNT_RECEIVED], fenv.fhm.cnt[tba_fh_pkg::FH_CNT_ON_TIME]));
    if (n_sent != per_sym * (n_sym + 1))
      env.error($sformatf("%0d frames sent, %0d meant", n_sent, per_sym * (n_sym + 1)));
    foreach (sent[i]) begin
      tba_fh_frame f = sent[i];
      int          n = f.sections[0].count;
      if (f.sym == 0) sym0_sent = 1;
      if (f.sections.size() != 1 || f.n_sent_bytes != head + n * tba_fh_pkg::PRB_BYTES_BFP ||
          (n != n_prb && f.sections[0].start + n != 100)) begin
        n_len_bad++;
        if (n_len_bad <= 5) env.error($sformatf("%s: not a frame of %0d PRB", f.describe(), n_prb));
      end
      if (f.fh_last - f.fh_first + 1 != (f.n_sent_bytes + 7) / 8) begin
        n_beat_bad++;
        if (n_beat_bad <= 5) env.error($sformatf("%s: idle cycles inside the frame", f.describe()));
      end
      if (i == 0) continue;
      // a frame waiting when the one before ended follows it at the minimum gap
      if (f.not_before > sent[i-1].last_cycle) begin
        n_bursts++;
        continue;
      end
      n_pairs++;
      if (f.fh_first - sent[i-1].fh_last - 1 != (sent[i-1].n_sent_bytes + 20 + 7) / 8 - (sent[i-1].n_sent_bytes + 7) / 8) begin
        n_gap_bad++;
        if (n_gap_bad <= 5)
          env.error($sformatf("%s: %0d idle cycles after the frame before", f.describe(),
                              f.fh_first - sent[i-1].fh_last - 1));
      end
    end
    if (!sym0_sent) env.error("no frame of symbol 0 sent");
    if (n_bursts != n_sym + 1 || n_pairs != (per_sym - 1) * (n_sym + 1))
      env.error($sformatf("%0d bursts and %0d frames at the minimum gap, %0d and %0d meant", n_bursts, n_pairs,
                          n_sym + 1, (per_sym - 1) * (n_sym + 1)));
    $display("[test] %0d frames in %0d bursts of %0d at %0.3f MHz, %0d at the minimum gap, %0d with a longer gap",
             n_sent, n_bursts, per_sym, fenv.du.fh_mhz, n_pairs - n_gap_bad, n_gap_bad);
    env.finish(p, p + length);
    env.summary(name);
  endtask

  // RESET ON THE DAC CADENCE
  // Carrier 0 on air, then a core reset whose first cycle falls on one phase
  // of the 4-cycle DAC grid, once for each phase (phase 0 has o_dac_valid
  // due). Every ready and valid output must be low in every reset cycle, the
  // first included. In the first cycle after the reset a register write and
  // a read are offered together and a frame starts on the stream. That frame
  // is dropped whole, and the frame after it is taken and counted. The lock
  // after each reset carries traffic that must commit and reach the DAC ports
  // as the model says.
  task reset_on_cadence(tba_cfg cfg, tba_fh_cfg fcfg);
    virtual tba_axil_if vif = env.bus.vif;
    pick_clock('{390.625, 402.84});
    cfg.car_en = '{1, 0};
    cfg.n_rb = '{25, 25};
    cfg.fft_shift = '{tba_cfg::shift_for(25), tba_cfg::shift_for(25)};
    for (int phase = 0; phase <= 4; phase++) begin
      longint      last;
      longint      cut;
      longint      rel;
      longint      aw_at = -1;
      longint      w_at = -1;
      longint      ar_at = -1;
      longint      b_at = -1;
      longint      r_at = -1;
      bit [1:0]    bresp;
      bit [1:0]    rresp;
      bit [31:0]   rdata;
      bit [31:0]   v;
      bit [11:0]   vlan = 12'($urandom_range(4094, 1));
      int          n_high = 0;
      tba_fh_frame a;
      tba_fh_frame b;

      // symbol 0 reaches the DAC ports whole before the reset
      length = 120000;
      fenv.du.stop = 0;
      fenv.drv.hold = 0;
      epoch(cfg, fcfg, length);
      fenv.du.bfp_mode = 2;
      traffic(length, '{1, 0});
      if (phase == 4) begin
        finish(length);
        return;
      end

      // the lock's own checks, with the cadence still running
      env.wait_until(p + length + $urandom_range(3));
      fenv.fh_check();
      env.sb.check(p, p + length);
      if (env.mon.cyc_q.size() == 0 || env.mon.cyc_q[$] < p) begin
        env.error($sformatf("phase %0d: no DAC valid after the lock at %0d", phase, p));
        continue;
      end

      // stop the unit, the pulses and software
      fenv.du.stop = 1;
      fenv.drv.queue.delete();
      env.pulse.next_pulse = -1;
      a = fenv.du.good_frame(2 * $urandom_range(3), env.model.syms[0][0], 0, 4, 1);
      a.not_before = 0;
      a.build();
      b = fenv.du.good_frame(2 * $urandom_range(3) + 1, env.model.syms[0][0], 0, 4, 1);
      b.when = WHEN_ANY;
      b.not_before = 0;
      b.build();
      env.bus.lock();

      // The reset is driven at the negedge inside the chosen cycle, so the
      // design sees it at the posedge that ends that cycle.
      @(negedge env.ctl.clk);
      last = env.mon.cyc_q[$];
      while (((env.ctl.cycle - last) & 3) != phase) @(negedge env.ctl.clk);
      cut = env.ctl.cycle;
      if (phase == 0 && env.mon.cyc_q[$] != cut - 4)
        env.error($sformatf("phase 0: DAC valid not running before the reset in cycle %0d (last at %0d)", cut,
                            env.mon.cyc_q[$]));
      env.ctl.rst_n <= 1'b0;

      // every reset cycle, the first one included
      for (int k = 0; k < 16; k++) begin
        @(posedge env.ctl.clk);
        if (vif.awready !== 1'b0 || vif.wready !== 1'b0 || vif.bvalid !== 1'b0 || vif.arready !== 1'b0 ||
            vif.rvalid !== 1'b0 || env.ctl.dac_valid !== 1'b0) begin
          n_high++;
          env.error($sformatf("phase %0d: reset cycle %0d: awready %b wready %b bvalid %b arready %b rvalid %b dac valid %b",
                              phase, k, vif.awready, vif.wready, vif.bvalid, vif.arready, vif.rvalid,
                              env.ctl.dac_valid));
        end
      end
      $display("[test] phase %0d: reset from cycle %0d, an output high in %0d of 16 reset cycles", phase, cut,
               n_high);

      // the page is back at its reset values, and the stream waits for the reset's end
      @(negedge env.ctl.clk);
      fenv.fhm.reset_counts();
      fenv.drv.cfg = new();
      fenv.drv.cfg.vlan = vlan;
      fenv.fcfg = fenv.drv.cfg;
      fenv.drv.queue.push_front(b);
      fenv.drv.queue.push_front(a);
      fenv.drv.hold = 0;
      fenv.drv.wait_core = 1;

      // first cycle after the reset: a write of FH_VLAN and a read of ID together
      env.ctl.rst_n <= 1'b1;
      vif.awvalid <= 1'b1;
      vif.awaddr <= tba_fh_pkg::REG_FH_VLAN;
      vif.awprot <= '0;
      vif.wvalid <= 1'b1;
      vif.wdata <= {20'd0, vlan};
      vif.wstrb <= 4'hF;
      vif.bready <= 1'b1;
      vif.arvalid <= 1'b1;
      vif.araddr <= tba_pkg::REG_ID;
      vif.arprot <= '0;
      vif.rready <= 1'b1;
      rel = env.ctl.cycle;
      while (b_at < 0 || r_at < 0) begin
        bit aw_now;
        bit w_now;
        bit ar_now;
        @(posedge env.ctl.clk);
        if (env.ctl.cycle - rel > 100) begin
          env.error($sformatf("phase %0d: access in the first cycle after the reset not answered (aw %0d w %0d ar %0d)",
                              phase, aw_at, w_at, ar_at));
          break;
        end
        aw_now = vif.awvalid && vif.awready;
        w_now = vif.wvalid && vif.wready;
        ar_now = vif.arvalid && vif.arready;
        if (aw_now) aw_at = env.ctl.cycle;
        if (w_now) w_at = env.ctl.cycle;
        if (ar_now) ar_at = env.ctl.cycle;
        if (vif.bvalid && b_at < 0) begin
          b_at = env.ctl.cycle;
          bresp = vif.bresp;
        end
        if (vif.rvalid && r_at < 0) begin
          r_at = env.ctl.cycle;
          rresp = vif.rresp;
          rdata = vif.rdata;
        end
        @(negedge env.ctl.clk);
        if (aw_now) vif.awvalid <= 1'b0;
        if (w_now) vif.wvalid <= 1'b0;
        if (ar_now) vif.arvalid <= 1'b0;
        if (b_at >= 0) vif.bready <= 1'b0;
        if (r_at >= 0) vif.rready <= 1'b0;
      end
      @(negedge env.ctl.clk);
      env.bus.idle();
      env.bus.busy = 0;
      $display("[test] phase %0d: after the reset in cycle %0d, AW %0d W %0d AR %0d B %0d R %0d", phase, rel, aw_at,
               w_at, ar_at, b_at, r_at);
      if (b_at >= 0 && (b_at != (aw_at > w_at ? aw_at : w_at) + 1 || bresp != 2'b00))
        env.error($sformatf("phase %0d: write response %0d in cycle %0d, handshakes in %0d and %0d", phase, bresp,
                            b_at, aw_at, w_at));
      if (r_at >= 0 && (r_at != ar_at + 3 || rresp != 2'b00 || rdata != env.block_id))
        env.error($sformatf("phase %0d: read of ID gave %h response %0d in cycle %0d, AR in %0d", phase, rdata, rresp,
                            r_at, ar_at));
      env.bus.rd(tba_fh_pkg::REG_FH_VLAN, v);
      if (v != {20'd0, vlan}) env.error($sformatf("phase %0d: FH_VLAN reads %h after the write of %h", phase, v, vlan));

      // the frame of the first cycle is dropped whole, the next one counts in FH_RECEIVED alone
      while (b.last_cycle < 0) @(negedge env.ctl.clk);
      if (a.fh_since_reset != 0)
        env.error($sformatf("phase %0d: the first frame started %0d stream cycles after the reset", phase,
                            a.fh_since_reset));
      fenv.fh_check();
      repeat (100) @(negedge env.ctl.clk);
    end
  endtask
endclass
