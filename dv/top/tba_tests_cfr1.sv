class tba_cfr1_tests extends tba_table_tests;

  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "cfr_switch_s1": cfr_switch_s1(cfg);
      "cfr_switch_both": cfr_switch_both(cfg);
      default: env.error({"unknown CFR stage 1 test ", name});
    endcase
    env.summary(name);
  endtask

  // STAGE 1 SETTINGS SWITCH
  // Stage 0 is bypassed in both frames, so stage 1 sees the mixer output.
  // Threshold, pulse table and length of stage 1 change at the first frame
  // boundary, and the four antennas have their own delays, so each one
  // switches at its own marker. The second threshold is low, about 1.4 times
  // the RMS, to put peaks between the markers of different antennas, and the
  // short pulse keeps the generators from running out on most of them.
  // Stage 0's threshold changes too and must have no effect.
  task cfr_switch_s1(tba_cfg cfg);
    tba_cfg next;
    two_subframes(cfg);
    cfg.ant_delay = '{0, 63, 17, 40};
    cfg.cfr_bypass = 2'b01;
    cfg.cfr_thresh[0] = 16'd7000;
    cfg.cfr_thresh[1] = 16'd6400;
    cfg.set_cfr_pulse(47, 0.14);
    next = cfg.copy();
    next.cfr_thresh[0] = 16'd6000;
    next.cfr_thresh[1] = 16'd4400;
    next.set_cfr_pulse(21, 0.15);
    switch_at_frame(cfg, next);
  endtask

  // BOTH STAGES SWITCH
  // Both stages are on in both frames, and thresholds, pulse table and length
  // change at the first frame boundary. Antennas 0 and 1 have delays 0 and 63,
  // antennas 2 and 3 delays of their own, so each antenna switches at its own
  // marker. Stage 0 sits about 1.6 times the RMS, low enough for a few peaks
  // within 200 samples of every marker, and stage 1 below it in both frames
  // to take peaks of its own. The short second pulse keeps the generators
  // from running out on most of them.
  task cfr_switch_both(tba_cfg cfg);
    tba_cfg next;
    two_subframes(cfg);
    cfg.ant_delay = '{0, 63, 17, 40};
    cfg.cfr_bypass = 2'b00;
    cfg.cfr_thresh[0] = 16'd5400;
    cfg.cfr_thresh[1] = 16'd4800;
    cfg.set_cfr_pulse(47, 0.14);
    next = cfg.copy();
    next.cfr_thresh[0] = 16'd5000;
    next.cfr_thresh[1] = 16'd4200;
    next.set_cfr_pulse(21, 0.15);
    // long reads, still inside 2 us, to fill every read slot of the DMA
    env.ddr.lat_min = 600;
    switch_at_frame(cfg, next);
  endtask
endclass
