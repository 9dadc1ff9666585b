class tba_capture;
  static function void write_bank(int fd, tba_cfg b);
    $fdisplay(fd, "tdd_pattern %0d", b.tdd_word());
    $fdisplay(fd, "dwpts_norm %0d", b.dwpts_norm);
    $fdisplay(fd, "dwpts_ext %0d", b.dwpts_ext);
    $fdisplay(fd, "ant_delay %0d %0d %0d %0d", b.ant_delay[0], b.ant_delay[1], b.ant_delay[2], b.ant_delay[3]);
    $fdisplay(fd, "cfr_bypass %0d", b.cfr_bypass);
    $fdisplay(fd, "cfr_thresh %0d %0d", b.cfr_thresh[0], b.cfr_thresh[1]);
    $fdisplay(fd, "cfr_pulse_len %0d", b.cfr_pulse_len);
    $fwrite(fd, "cfr_pulse");
    foreach (b.pulse[i]) begin
      shortint tap_i = b.pulse[i][15:0];
      shortint tap_q = b.pulse[i][31:16];
      $fwrite(fd, " %0d %0d", tap_i, tap_q);
    end
    $fwrite(fd, "\n");
    for (int c = 0; c < 2; c++) begin
      $fdisplay(fd, "car%0d_enable %0d", c, b.car_en[c]);
      $fdisplay(fd, "car%0d_n_rb %0d", c, b.n_rb[c]);
      $fdisplay(fd, "car%0d_cp_mask %0d", c, b.cp_mask[c]);
      $fdisplay(fd, "car%0d_fft_shift %0d", c, b.fft_shift[c]);
      $fdisplay(fd, "car%0d_win_len %0d", c, b.win_len[c]);
      $fwrite(fd, "car%0d_win", c);
      for (int i = 0; i < 64; i++) $fwrite(fd, " %0d", b.win[c][i]);
      $fwrite(fd, "\n");
      $fdisplay(fd, "car%0d_nco_freq %0d", c, b.nco[c]);
      $fdisplay(fd, "car%0d_gain %0d %0d %0d %0d", c, b.gain[c], b.gain[2+c], b.gain[4+c], b.gain[6+c]);
    end
  endfunction

  // config.txt, symbols.txt and dac.txt, cycles counted from the locking pulse
  static function int write(string dir, tba_ref_model model, tba_dac_monitor mon, longint from, longint to);
    return write_files({dir, "/config.txt"}, {dir, "/symbols.txt"}, {dir, "/dac.txt"}, model, mon, from, to,
                       -(longint'(1) << 62));
  endfunction

  // One piece of a run checked while it goes on: the three capture files as
  // STREAM/NNNNN_*.txt, then NNNNN_ready with the cycles the piece owns. The
  // stream checker waits for the ready file, so it is written last.
  static function int write_piece(string stream, int k, tba_ref_model model, tba_dac_monitor mon,
                                  longint from, longint to, longint own_lo, longint own_hi, longint sym_from);
    string prefix = $sformatf("%s/%05d_", stream, k);
    int    fd;
    if (write_files({prefix, "config.txt"}, {prefix, "symbols.txt"}, {prefix, "dac.txt"}, model, mon, from,
                    to, sym_from) != 0)
      return 1;
    fd = $fopen({prefix, "ready"}, "w");
    if (fd == 0) begin
      $error("[capture] cannot write %sready", prefix);
      return 1;
    end
    $fdisplay(fd, "piece %0d from %0d to %0d own %0d %0d", k, from - model.p, to - model.p, own_lo - model.p,
              own_hi - model.p);
    $fclose(fd);
    return 0;
  endfunction

  // Symbols whose gate at an antenna ends before sym_from are left out
  static function int write_files(string config_path, string symbols_path, string dac_path, tba_ref_model model,
                                  tba_dac_monitor mon, longint from, longint to, longint sym_from);
    int fd;
    int first = mon.first_at(from);
    int last = mon.first_at(to);
    longint end_cycle = (last > first) ? mon.cyc_q[last-1] : from;

    fd = $fopen(config_path, "w");
    if (fd == 0) begin
      $error("[capture] cannot write %s", config_path);
      return 1;
    end
    $fdisplay(fd, "advance %0d", model.banks[0].advance);
    $fdisplay(fd, "sfn_init %0d", model.banks[0].sfn_init);
    $fdisplay(fd, "pulse_cycle 0");
    write_bank(fd, model.banks[0]);
    for (int f = 1; f < model.banks.size(); f++) begin
      $fdisplay(fd, "bank %0d", f);
      write_bank(fd, model.banks[f]);
    end
    $fclose(fd);

    fd = $fopen(symbols_path, "w");
    for (int c = 0; c < 2; c++)
      for (int k = 0; k < model.syms[c].size(); k++) begin
        tba_sym s = model.syms[c][k];
        if (!s.tx) continue;
        for (int a = 0; a < 4; a++) begin
          longint st = model.dac_start(s, a);
          bit zero = s.zero_ant[a] || s.desc == null;
          if (st >= end_cycle || st + 16 * s.gate_len < sym_from) continue;
          $fdisplay(fd, "SYM %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", c, a, s.sfn, s.sf, s.sym,
                    st - model.p, s.cp_len, s.gate_len, s.last_tx, zero);
          if (!zero) begin
            int g[$];
            model.grid_of(s, a, g);
            $fwrite(fd, "GRID");
            foreach (g[i]) begin
              if (i % 24 == 0) $fwrite(fd, "\n");
              $fwrite(fd, " %0d", g[i]);
            end
            $fwrite(fd, "\n");
          end
        end
      end
    $fclose(fd);

    fd = $fopen(dac_path, "w");
    for (int i = first; i < last; i++) begin
      bit [127:0] v = mon.iq_q[i];
      shortint    part[8];
      // through shortint, because one simulator prints $signed() of a part-select unsigned
      for (int k = 0; k < 8; k++) part[k] = v[16*k+:16];
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", mon.cyc_q[i] - model.p,
                part[0], part[1], part[2], part[3], part[4], part[5], part[6], part[7]);
    end
    $fclose(fd);
    return 0;
  endfunction
endclass
