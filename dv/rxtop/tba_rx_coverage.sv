class tba_rx_coverage;
  typedef enum int {
    OUT_SLOT,
    OUT_HEADER_ERR,
    OUT_RING_FULL,
    OUT_SLOT_SIZE,
    OUT_STOPPED,
    OUT_FLUSH,
    OUT_REFUSED,
    OUT_OTHER
  } outcome_e;

  // EXPECTED SYMBOL
  // Sampled once its slot or drop is resolved.
  covergroup cg_rx_symbol with function sample(int n_rb, bit comp, bit cp_ext, bit uppts, int outcome);
    rb_count: coverpoint n_rb {
      bins rb_6 = {6};
      bins rb_15 = {15};
      bins rb_25 = {25};
      bins rb_50 = {50};
      bins rb_75 = {75};
      bins rb_100 = {100};
    }
    compressed: coverpoint comp {
      bins off = {0};
      bins on = {1};
    }
    cp_type: coverpoint cp_ext {
      bins normal = {0};
      bins extended = {1};
    }
    special_subframe: coverpoint uppts {
      bins uppts = {1};
    }
    result: coverpoint outcome {
      bins slot = {OUT_SLOT};
      bins header_err = {OUT_HEADER_ERR};
      bins ring_full = {OUT_RING_FULL};
      bins slot_size = {OUT_SLOT_SIZE};
      bins stopped = {OUT_STOPPED};
      bins flush = {OUT_FLUSH};
      bins refused = {OUT_REFUSED};
    }
    rb_x_mode: cross rb_count, compressed;
    cp_x_mode: cross cp_type, compressed;
  endgroup

  // PRACH REPETITION
  covergroup cg_rx_prach with function sample(int format, int repetition, int outcome);
    prach_format: coverpoint format {
      bins f0 = {0};
      bins f1 = {1};
      bins f2 = {2};
      bins f3 = {3};
      bins f4 = {4};
    }
    prach_repetition: coverpoint repetition {
      bins first = {0};
      bins second = {1};
    }
    prach_result: coverpoint outcome {
      bins slot = {OUT_SLOT};
      bins flush = {OUT_FLUSH};
      bins ring_full = {OUT_RING_FULL};
    }
  endgroup

  // SKIPPED PRACH OCCASION
  // Only formats 1 to 3 outlast the next subframe's occasion.
  covergroup cg_rx_prach_skip with function sample(int format);
    skip_format: coverpoint format {
      bins f1 = {1};
      bins f2 = {2};
      bins f3 = {3};
    }
  endgroup

  // ANTENNA STATUS OF A PUBLISHED SLOT
  covergroup cg_rx_antenna with function sample(bit lost, bit bus_err);
    lost_block: coverpoint lost {
      bins lost = {1};
    }
    bus_error: coverpoint bus_err {
      bins data = {1};
    }
  endgroup

  // COUNTERS AT THE END OF A RUN
  covergroup cg_rx_counters with function sample(int cadence, int overrun, int ring_full, int slot_size, int bus_err,
                                                 int pulse_err);
    cadence_err: coverpoint cadence {
      bins some = {[1:$]};
    }
    overrun_cnt: coverpoint overrun {
      bins some = {[1:$]};
    }
    ring_full_cnt: coverpoint ring_full {
      bins some = {[1:$]};
    }
    slot_size_cnt: coverpoint slot_size {
      bins some = {[1:$]};
    }
    bus_err_cnt: coverpoint bus_err {
      bins some = {[1:$]};
    }
    pulse_err_cnt: coverpoint pulse_err {
      bins some = {[1:$]};
    }
  endgroup

  // POOL WORST CASE OF THE SIZE DERIVATION
  covergroup cg_rx_pool with function sample(bit case_met);
    worst_case: coverpoint case_met {
      bins reached = {1};
    }
  endgroup

  function new();
    cg_rx_pool = new();
    cg_rx_symbol = new();
    cg_rx_prach = new();
    cg_rx_prach_skip = new();
    cg_rx_antenna = new();
    cg_rx_counters = new();
  endfunction

  function void sample_symbol(tba_rx_sym s, tba_rx_bank b);
    int o;
    case (s.outcome)
      "slot": o = OUT_SLOT;
      "header_err": o = OUT_HEADER_ERR;
      "ring_full": o = OUT_RING_FULL;
      "slot_size": o = OUT_SLOT_SIZE;
      "stopped": o = OUT_STOPPED;
      "flush", "reset": o = OUT_FLUSH;
      "refused": o = OUT_REFUSED;
      default: o = OUT_OTHER;
    endcase
    if (s.prach) cg_rx_prach.sample(s.format, s.symbol, o);
    else cg_rx_symbol.sample(s.n_rb, s.comp, s.cp_ext, b.tdd[2*s.subframe+:2] == 2'd1, o);
    if (s.trace != null)
      for (int a = 0; a < 4; a++) cg_rx_antenna.sample(s.trace.hdr[2][8*a], s.trace.hdr[2][8*a+2]);
  endfunction
endclass
