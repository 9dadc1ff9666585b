class tba_table_tests extends tba_test_base;

  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "stream_smoke": stream_smoke(cfg);
      "win_table": win_table(cfg);
      "cfr_switch": cfr_switch(cfg);
      default: env.error({"unknown table test ", name});
    endcase
    env.summary(name);
  endtask

  task setup(tba_cfg cfg, longint len, output longint p, input tba_cfg later = null);
    env.sw.write_config(cfg);
    env.sw.commit();
    for (int c = 0; c < 2; c++)
      if (cfg.car_en[c]) env.sw.setup_ring(c, 40'h80_0000_1000 + 40'h1_0000 * c, 64);
    p = env.ctl.cycle + 400;
    $display("[test] programmed at %0d, lock pulse at %0d, run of %0d cycles", env.ctl.cycle, p, len);
    env.plan(cfg, p, p + len, later);
    env.pulse.start(p);
    post_rings(p + len + 100000, cfg.car_en);
  endtask

  // Subframes 9 of frame 0 and 0 of frame 1 sent, the rest uplink
  function void two_subframes(tba_cfg cfg);
    cfg.car_en = '{1, 1};
    cfg.tdd = '{2'd0, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd0};
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
  endfunction

  // Runs into subframe 0 of frame 1 with next committed for the frame boundary
  task switch_at_frame(tba_cfg cfg, tba_cfg next);
    longint p;
    length = cycles(longint'(tba_pkg::FRAME_CYC) - cfg.advance + tba_pkg::FRAME_CYC + 16 * 30720 + 60000);
    setup(cfg, length, p, next);
    env.commit_next(next);
    env.wait_until(p + length);
    env.finish(p, p + length);
  endtask

  // STREAM CHECK
  // Both carriers at full load with W = 32 on carrier 1 and delays 0, 63, 17,
  // 40, checked piece by piece by the stream checker.
  task stream_smoke(tba_cfg cfg);
    longint p;
    cfg.car_en = '{1, 1};
    cfg.set_window(1, 32);
    cfg.nco[0] = 32'hF000_0000;
    cfg.nco[1] = 32'h1000_0000;
    cfg.ant_delay = '{0, 63, 17, 40};
    length = cycles(2_300_000);
    setup(cfg, length, p);
    env.stream_check(p + length);
    env.finish(p, p + length, 1, '{default: 0}, 0);
  endtask

  // WINDOW TABLE SWITCH
  // Subframes 9 of frame 0 and 0 of frame 1 are sent, the rest is uplink.
  // Both carriers change table and W at the first frame boundary, so symbol 0
  // of frame 1 overlaps the old frame's last symbol with the old falling
  // window and the new rising one.
  task win_table(tba_cfg cfg);
    tba_cfg next;
    two_subframes(cfg);
    cfg.set_window(0, 32);
    cfg.set_window_linear(1, 64);
    next = cfg.copy();
    next.set_window_linear(0, 64);
    next.set_window(1, 16);
    switch_at_frame(cfg, next);
  endtask

  // CFR SETTINGS SWITCH
  // CFR on with sparse peaks on both carriers, delays 0, 63, 0, 63, and pulse,
  // length and thresholds changed at the first frame boundary. The capture is
  // compared sample by sample with the peak-cancellation model.
  task cfr_switch(tba_cfg cfg);
    tba_cfg next;
    two_subframes(cfg);
    cfg.ant_delay = '{0, 63, 0, 63};
    cfg.cfr_bypass = 2'b00;
    cfg.cfr_thresh[0] = 16'd7000;
    cfg.cfr_thresh[1] = 16'd7600;
    cfg.set_cfr_pulse(63, 0.16);
    next = cfg.copy();
    next.cfr_thresh[0] = 16'd6600;
    next.cfr_thresh[1] = 16'd7200;
    next.set_cfr_pulse(31, 0.10);
    switch_at_frame(cfg, next);
  endtask
endclass
