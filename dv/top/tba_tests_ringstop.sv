class tba_ringstop_tests extends tba_test_base;
  function new(tba_env env);
    super.new(env);
  endfunction

  task run(string name, tba_cfg cfg);
    case (name)
      "reset_on_cadence": reset_on_cadence(cfg);
      default: env.error({"unknown ring stop test ", name});
    endcase
    env.summary(name);
  endtask

  // RESET ON THE DAC CADENCE
  // One lock per phase of the 4-cycle DAC grid, each ended by a reset whose
  // first cycle falls on that phase. Phase 0 is a cycle with o_dac_valid due.
  task reset_on_cadence(tba_cfg cfg);
    longint p;
    longint last;
    longint cut;
    int     n_high;

    cfg.car_en = '{1, 0};
    for (int phase = 0; phase < 4; phase++) begin
      env.sw.stop = 0;
      env.sw.write_config(cfg);
      env.sw.commit();
      env.sw.setup_ring(0, 40'h80_0000_1000 + 40'h10_0000 * phase, 64);
      p = env.ctl.cycle + 400;
      env.plan(cfg, p, p + 60000);
      post_rings(p + 60000, cfg.car_en);
      env.pulse.start(p);

      // let the cadence run, then stop software and the pulses
      env.wait_until(p + 20000 + $urandom_range(3));
      if (env.mon.cyc_q.size() == 0 || env.mon.cyc_q[$] < p) begin
        env.error($sformatf("phase %0d: no DAC valid after the lock at %0d", phase, p));
        continue;
      end
      env.pulse.next_pulse = -1;
      env.sw.stop = 1;
      while (env.bus.busy) @(negedge env.ctl.clk);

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
      n_high = 0;
      for (int k = 0; k < 16; k++) begin
        @(posedge env.ctl.clk);
        if (env.ctl.dac_valid !== 1'b0) begin
          n_high++;
          env.error($sformatf("phase %0d: o_dac_valid %b in reset cycle %0d (cycle %0d)", phase, env.ctl.dac_valid,
                              k, env.ctl.cycle));
        end
      end
      $display("[test] phase %0d: reset from cycle %0d, DAC valid high in %0d of 16 reset cycles", phase, cut,
               n_high);
      env.reset_and_access(4);
      env.sw.stop = 0;
      repeat (8) @(negedge env.ctl.clk);
    end
  endtask
endclass
