class tba_dac_monitor;
  virtual tba_ctl_if ctl;
  longint     cyc_q[$];
  bit [127:0] iq_q[$];
  bit         enabled = 1;
  int         n_unknown;

  function new(virtual tba_ctl_if ctl);
    this.ctl = ctl;
  endfunction

  task run();
    forever begin
      @(posedge ctl.clk);
      if (ctl.rst_n === 1'b1 && $isunknown(ctl.dac_valid)) begin
        n_unknown++;
        if (n_unknown <= 5) $error("[dac] cycle %0d: o_dac_valid unknown", ctl.cycle);
      end
      if (enabled && ctl.dac_valid === 1'b1) begin
        if ($isunknown(ctl.dac_iq)) begin
          n_unknown++;
          if (n_unknown <= 5) $error("[dac] cycle %0d: unknown bits in o_dac_iq %h", ctl.cycle, ctl.dac_iq);
        end
        cyc_q.push_back(ctl.cycle);
        iq_q.push_back(ctl.dac_iq);
      end
    end
  endtask

  function int first_at(longint from);
    int lo = 0;
    int hi = cyc_q.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (cyc_q[mid] < from) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  static function bit [31:0] lane(bit [127:0] v, int a);
    return v[32*a+:32];
  endfunction
endclass
