// Drives frames onto the stream port at line rate, in order of their earliest cycle
class tba_fh_driver;
  virtual tba_fh_if  vif;
  virtual tba_ctl_if ctl;
  tba_fh_frame       queue[$];   // waiting, sorted by not_before
  tba_fh_frame       sent[$];    // every frame whose first beat went out, in order
  tba_fh_frame       cur;
  tba_fh_cfg         cfg;        // settings software wrote last
  bit                hold;       // start no new frame
  int                reset_req;  // stream reset cycles still to drive
  longint            idle_since;
  int                n_beats;
  real               line_half_ns = 1.28;  // half period of the line-rate clock
  bit                line_gaps;  // idle cycles inside frames to keep to 25 Gb/s on a faster clock
  bit                no_ifg;     // no interframe gap, beyond the specified rate
  bit                start_after_reset;  // a frame may start in the first cycle after a stream reset
  int                quiet = -1;         // stream cycles since both resets were last seen released
  longint            reset_end;          // core cycle of that release
  bit [7:0]          seq[8];     // next SEQ_ID of each stream's eAxC
  int                clock_khz = 390625;
  bit                wait_core;  // start the next frame as soon as the core reset has ended
  longint            fh_cycle;   // stream clock cycles since the run began

  function new(virtual tba_fh_if vif, virtual tba_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
    reset_req = 16;
  endfunction

  function void set_clock(real mhz);
    vif.half_ns = 500.0 / mhz;
    clock_khz = int'(mhz * 1000.0);
  endfunction

  function void push(tba_fh_frame f);
    int i = queue.size();
    while (i > 0 && queue[i-1].not_before > f.not_before) i--;
    queue.insert(i, f);
  endfunction

  function bit idle();
    return cur == null;
  endfunction

  task wait_idle(int cycles);
    forever begin
      @(negedge ctl.clk);
      if (cur == null && ctl.cycle - idle_since >= cycles) return;
    end
  endtask

  function void drive_idle();
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
    vif.tuser <= 1'b0;
    vif.tkeep <= '0;
    vif.tdata <= '0;
  endfunction

  task run();
    int beat;
    int n_beat;
    int gap = 0;
    vif.rst_n <= 1'b0;
    drive_idle();
    forever begin
      @(posedge vif.clk);
      fh_cycle++;
      // cycles since the later reset ended, counted for the beat driven now
      if (reset_req > 1 || (reset_req == 1 && !start_after_reset) || ctl.rst_n !== 1'b1) quiet = -1;
      else if (quiet < 0) begin
        quiet = 0;
        reset_end = ctl.cycle;
      end else quiet++;
      if (ctl.rst_n !== 1'b1 && cur != null) cur.cut_core = 1;

      // stream reset
      if (reset_req > 0) begin
        reset_req--;
        vif.rst_n <= 1'b0;
        drive_idle();
        if (cur != null) begin
          cur.cut_reset = 1;
          cur.last_cycle = ctl.cycle;
          cur = null;
          vif.keep_fault <= 1'b0;
          idle_since = ctl.cycle;
        end
        gap = 0;
        if (reset_req > 0 || !start_after_reset) continue;
        vif.rst_n <= 1'b1;
      end else vif.rst_n <= 1'b1;

      if (cur == null && wait_core) begin
        if (ctl.rst_n !== 1'b1) begin
          drive_idle();
          continue;
        end
        wait_core = 0;
        gap = 0;
      end
      if (cur == null) begin
        if (gap > 0) begin
          gap--;
          drive_idle();
          continue;
        end
        if (hold || queue.size() == 0 || queue[0].not_before > ctl.cycle) begin
          drive_idle();
          continue;
        end
        cur = queue.pop_front();
        if (cur.bytes.size() == 0) cur.build();
        if (cur.seq_auto && cur.stream >= 0) begin
          seq[cur.stream] += 8'(cur.seq_skip);
          cur.seq = seq[cur.stream];
          seq[cur.stream]++;
          if (cur.bytes.size() > cur.e_off() + 6) cur.bytes[cur.e_off()+6] = cur.seq;
        end
        cur.cfg = cfg;
        cur.first_cycle = ctl.cycle;
        cur.fh_first = fh_cycle;
        cur.n_sent_bytes = cur.bytes.size();
        cur.clock_khz = clock_khz;
        cur.fh_since_reset = quiet;
        cur.core_since_reset = ctl.cycle - reset_end;
        cur.sent = 1;
        sent.push_back(cur);
        beat = 0;
        n_beat = (cur.bytes.size() + 7) / 8;
        vif.keep_fault <= (cur.keep_fault != 0);
      end else if ((beat > 0 && $urandom_range(99) < cur.gaps_pct) ||
                   (line_gaps && $urandom_range(9999) < 303)) begin
        vif.tvalid <= 1'b0;
        continue;
      end

      // one beat
      begin
        bit [63:0] d = '0;
        bit [7:0]  k = '0;
        for (int j = 0; j < 8; j++)
          if (8 * beat + j < cur.bytes.size()) begin
            d[8*j+:8] = cur.bytes[8*beat+j];
            k[j] = 1'b1;
          end
        if (cur.keep_fault == 1 && beat == 1 && n_beat > 2) k = 8'h7F;
        if (cur.keep_fault == 2 && beat == n_beat - 1) k = 8'h05;
        vif.tvalid <= 1'b1;
        vif.tdata <= d;
        vif.tkeep <= k;
        vif.tlast <= (beat == n_beat - 1);
        vif.tuser <= (beat == n_beat - 1) && cur.tuser;
        n_beats++;
        beat++;
        if (beat == n_beat) begin
          cur.last_cycle = ctl.cycle;
          cur.fh_last = fh_cycle;
          gap = no_ifg ? 0 : (cur.bytes.size() + 20 + 7) / 8 - n_beat;
          cur = null;
          idle_since = ctl.cycle;
        end
      end
    end
  endtask

  task reset_stream(int cycles);
    reset_req = cycles;
    while (reset_req > 0) @(negedge ctl.clk);
  endtask
endclass
