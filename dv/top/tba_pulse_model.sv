class tba_pulse_model;
  virtual tba_ctl_if ctl;
  longint next_pulse = -1;  // cycle of the next regular pulse, -1 for none
  longint period = 4915200;
  longint extra[$];         // additional pulses
  longint sent[$];          // every pulse driven

  function new(virtual tba_ctl_if ctl);
    this.ctl = ctl;
  endfunction

  // Regular pulses from cycle first on
  function void start(longint first);
    next_pulse = first;
  endfunction

  // Move the regular train so that its next pulse comes at cycle at
  function void shift_next(longint at);
    next_pulse = at;
  endfunction

  function void drop_next();
    next_pulse += period;
  endfunction

  function void add(longint at);
    extra.push_back(at);
  endfunction

  // First pulse driven at or after cycle from
  function longint first_after(longint from);
    foreach (sent[i]) if (sent[i] >= from) return sent[i];
    return -1;
  endfunction

  task run();
    ctl.frame_pulse <= 1'b0;
    forever begin
      bit pulse;
      @(negedge ctl.clk);
      pulse = 0;
      if (next_pulse >= 0 && ctl.cycle == next_pulse) begin
        pulse = 1;
        next_pulse += period;
      end
      foreach (extra[i]) if (extra[i] == ctl.cycle) pulse = 1;
      if (pulse) sent.push_back(ctl.cycle);
      ctl.frame_pulse <= pulse;
    end
  endtask
endclass
