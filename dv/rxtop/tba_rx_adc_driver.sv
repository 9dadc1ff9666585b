class tba_rx_adc_driver;
  virtual tba_adc_if vif;
  virtual tba_ctl_if ctl;
  tba_rx_case        tcase;
  longint            t0;         // clock cycle of case cycle 0
  int                n_valid;
  int                n_skipped;
  int                n_extra;
  longint            extra_at[longint];  // case cycle to the line whose inverse goes out

  function new(virtual tba_adc_if vif, virtual tba_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  task run(tba_rx_case tcase, longint t0);
    this.tcase = tcase;
    this.t0 = t0;
    foreach (tcase.extra_line[i])
      extra_at[tcase.adc_first + 4 * tcase.extra_line[i] + tcase.extra_delay[i]] = tcase.extra_line[i];
    vif.valid <= 1'b0;
    vif.iq <= '0;
    forever begin
      longint c;
      @(negedge ctl.clk);
      c = ctl.cycle - t0;
      if (c >= tcase.adc_first && (c - tcase.adc_first) % 4 == 0) begin
        longint k = (c - tcase.adc_first) / 4;
        bit [127:0] w = (k < tcase.adc.size()) ? tcase.adc[k] : '0;
        bit skip = tcase.skip.exists(int'(k));
        if (k >= tcase.adc.size() && tcase.adc_period > 0)
          w = tcase.adc[tcase.adc.size() - tcase.adc_period + (k - tcase.adc.size()) % tcase.adc_period];
        vif.valid <= !skip;
        vif.iq <= w;
        if (skip) n_skipped++;
        else n_valid++;
      end else if (extra_at.exists(c)) begin
        vif.valid <= 1'b1;
        vif.iq <= ~tcase.adc[extra_at[c]];
        n_extra++;
      end else begin
        vif.valid <= 1'b0;
      end
    end
  endtask
endclass
