class tba_coverage;
  typedef enum int {
    ZERO_NONE,
    ZERO_MISSING,
    ZERO_INVALID,
    ZERO_GRID_LATE,
    ZERO_BUS_ERR,
    ZERO_LATE_SYM,
    ZERO_RING_ABORT,
    ZERO_OTHER
  } zero_cause_e;

  longint lock_cycle = -1;  // locking pulse of the frames already sampled
  int     next_frame;

  // TRANSMITTED SYMBOL
  // Sampled when the scoreboard has compared a symbol's DAC samples.
  covergroup cg_symbol with function sample(tba_sym s, tba_cfg b, bit special, int cause);
    rb_count: coverpoint s.n_rb {
      bins rb_6 = {6};
      bins rb_15 = {15};
      bins rb_25 = {25};
      bins rb_50 = {50};
      bins rb_75 = {75};
      bins rb_100 = {100};
    }
    cp_type: coverpoint s.cp_ext {
      bins normal = {0};
      bins extended = {1};
    }
    window_length: coverpoint s.win_len {
      bins w_0 = {0};
      bins w_8 = {8};
      bins w_16 = {16};
      bins w_32 = {32};
      bins w_64 = {64};
    }
    ramp: coverpoint {s.gate_len < s.cp_len + 2048, s.last_tx} {
      bins cut = {2'b10, 2'b11};
      bins gap = {2'b01};
    }
    dwpts_normal: coverpoint b.dwpts_norm iff (special && !s.cp_ext) {
      bins dwpts_6592 = {6592};
      bins dwpts_19760 = {19760};
      bins dwpts_21952 = {21952};
      bins dwpts_24144 = {24144};
    }
    dwpts_extended: coverpoint b.dwpts_ext iff (special && s.cp_ext) {
      bins dwpts_7680 = {7680};
      bins dwpts_20480 = {20480};
      bins dwpts_23040 = {23040};
      bins dwpts_25600 = {25600};
    }
    zero_cause: coverpoint cause {
      bins missing = {ZERO_MISSING};
      bins invalid_desc = {ZERO_INVALID};
      bins grid_late = {ZERO_GRID_LATE};
      bins bus_err = {ZERO_BUS_ERR};
      bins late_sym = {ZERO_LATE_SYM};
      bins ring_abort = {ZERO_RING_ABORT};
    }
  endgroup

  // Normal and extended CP back to back on one carrier with a window
  covergroup cg_cp_change with function sample(bit to_extended);
    direction: coverpoint to_extended {
      bins extended_to_normal = {0};
      bins normal_to_extended = {1};
    }
  endgroup

  // FRAME START
  // Sampled with the frame bank in force once the frame has started.
  covergroup cg_frame with function sample(tba_cfg b, bit [19:0] tdd, bit both_carriers);
    duplex: coverpoint tdd {
      bins fdd = {0};
      bins tdd = {[1:$]};
    }
    cfr: coverpoint b.cfr_bypass {
      bins on = {[0:2]};
      bins off = {3};
    }
    carrier_cp: coverpoint b.cp_mask[0] == b.cp_mask[1] iff (both_carriers) {
      bins differ = {0};
      bins same = {1};
    }
  endgroup

  covergroup cg_antenna_delay with function sample(int delay);
    value: coverpoint delay {
      bins d_0 = {0};
      bins d_1_31 = {[1:31]};
      bins d_32_62 = {[32:62]};
      bins d_63 = {63};
    }
  endgroup

  // A frame bank that differs from the one of the frame before
  covergroup cg_reconfig with function sample(bit rb_changed, bit window_changed, bit nco_changed,
                                             int grown, int shrunk);
    rb_count: coverpoint rb_changed {bins changed = {1};}
    window: coverpoint window_changed {bins changed = {1};}
    nco: coverpoint nco_changed {bins changed = {1};}
    antenna_delay_grow: coverpoint grown {bins changed = {[1:$]};}
    antenna_delay_shrink: coverpoint shrunk {bins changed = {[1:$]};}
  endgroup

  // DESCRIPTOR STATUS
  // Sampled when the status word the block wrote back has been checked.
  covergroup cg_descriptor with function sample(tba_desc d, tba_sym t);
    doorbell: coverpoint d.visible - t.deadline {
      bins at_deadline = {0};
      bins one_cycle_late = {1};
      bins frame_early = {[-longint'(2 * tba_pkg::FRAME_CYC):-longint'(tba_pkg::FRAME_CYC) - 1]};
    }
    late_for_zero_symbol: coverpoint t.desc == null && t.why == "missing descriptor" &&
                                       d.exp_code == tba_pkg::DSTAT_LATE {
      bins late_desc = {1};
    }
  endgroup

  // COUNTERS AND TEST EVENTS
  covergroup cg_cfr_skip with function sample(int count);
    generator_exhausted: coverpoint count {bins skipped = {[1:$]};}
  endgroup

  // Offset of the new locking pulse from the old pulse train, in cycles
  covergroup cg_relock with function sample(longint offset);
    phase: coverpoint offset {
      bins same_phase = {0};
      bins pulse_shifted = {1, tba_pkg::FRAME_CYC - 1};
      bins new_phase = {[2 : tba_pkg::FRAME_CYC - 2]};
    }
  endgroup

  covergroup cg_ring_abort with function sample(int reads_open, bit restarted);
    reads_in_flight: coverpoint reads_open iff (!restarted) {bins some = {[1:$]};}
    restart: coverpoint restarted {bins served_after_restart = {1};}
  endgroup

  function new();
    cg_symbol = new();
    cg_cp_change = new();
    cg_frame = new();
    cg_antenna_delay = new();
    cg_reconfig = new();
    cg_descriptor = new();
    cg_cfr_skip = new();
    cg_relock = new();
    cg_ring_abort = new();
  endfunction

  // Zero symbols by the cause the model gives them
  static function int zero_cause(string why);
    case (why)
      "": return ZERO_NONE;
      "missing descriptor": return ZERO_MISSING;
      "invalid descriptor": return ZERO_INVALID;
      "grid late": return ZERO_GRID_LATE;
      "grid bus error": return ZERO_BUS_ERR;
      "ring abort": return ZERO_RING_ABORT;
      default: return ZERO_OTHER;
    endcase
  endfunction

  function void symbol(tba_ref_model model, tba_sym s, tba_sym prev_sym);
    tba_cfg b = model.bank(s.frame);
    cg_symbol.sample(s, b, b.sf_kind(s.sf) == 1, zero_cause(s.why));
    if (prev_sym != null && prev_sym.tx && prev_sym.cp_ext != s.cp_ext && s.win_len > 0)
      cg_cp_change.sample(s.cp_ext);
  endfunction

  function void frame(tba_ref_model model, int f);
    tba_cfg b = model.bank(f);
    cg_frame.sample(b, b.tdd_word(), b.car_en[0] && b.car_en[1]);
    foreach (b.ant_delay[k]) cg_antenna_delay.sample(b.ant_delay[k]);
    if (f > 0 && f < model.banks.size()) begin
      tba_cfg a = model.banks[f-1];
      int     grown = 0;
      int     shrunk = 0;
      foreach (b.ant_delay[k]) begin
        if (b.ant_delay[k] > a.ant_delay[k]) grown++;
        if (b.ant_delay[k] < a.ant_delay[k]) shrunk++;
      end
      cg_reconfig.sample(a.n_rb != b.n_rb, a.win_len != b.win_len || a.win != b.win, a.nco != b.nco, grown,
                         shrunk);
    end
  endfunction

  // Samples every frame once its start has passed under the current lock
  task watch_frames(tba_ref_model model, virtual tba_ctl_if ctl);
    forever begin
      repeat (64) @(posedge ctl.clk);
      if (model.banks.size() == 0) continue;
      if (model.p != lock_cycle) begin
        lock_cycle = model.p;
        next_frame = 0;
      end
      while (model.frame_start(next_frame) <= ctl.cycle && model.frame_start(next_frame) < model.horizon) begin
        frame(model, next_frame);
        next_frame++;
      end
    end
  endtask
endclass
