class tba_stim;
  localparam int N_EVENTS = 3;

  localparam int AT_DEADLINE = 0;
  localparam int JUST_LATE = 1;
  localparam int LATE = 2;
  localparam int JUST_EARLY = 3;
  localparam int EARLY = 4;

  rand int  ring_size;
  rand bit  full_range;  // descriptors cover the whole RB range
  rand int  commit_delay;  // bank write of the next frame, cycles after the first frame start

  // Timed doorbells, at most one per subframe of the first frame. The event
  // takes transmitted symbol sym_pick modulo the count of its subframe.
  rand int  sf_of[N_EVENTS];
  rand int  sym_pick[N_EVENTS];
  rand bit  car[N_EVENTS];
  rand int  kind[N_EVENTS];
  rand int  offset[N_EVENTS];  // doorbell cycle minus descriptor deadline
  int       n_events;  // events the pattern has room for
  bit [9:0] tx_sf;  // subframes of the first frame that send

  // filled by the test
  tba_sym   sym[N_EVENTS];
  longint   target[N_EVENTS];
  tba_desc  desc[N_EVENTS];

  constraint c_ring {
    ring_size inside {[4 : 64]};
    ring_size dist {64 := 2, [4 : 63] :/ 2};
    full_range dist {0 := 1, 1 := 1};
  }

  // The next bank is written well before the record-time boundary of the next frame
  constraint c_commit {
    commit_delay inside {[20000 : 4_700_000]};
    commit_delay dist {[20000 : 100000] :/ 1, [100001 : 4_700_000] :/ 2};
  }

  constraint c_events {
    foreach (sf_of[i]) {
      sf_of[i] inside {[0 : 9]};
      sym_pick[i] inside {[0 : 13]};
      if (i > 0 && i < n_events) sf_of[i] > sf_of[i-1];
      if (i < n_events) ((tx_sf >> sf_of[i]) & 1) == 1;
    }
  }

  constraint c_offset {
    foreach (kind[i]) {
      kind[i] dist {AT_DEADLINE := 3, JUST_LATE := 2, LATE := 1, JUST_EARLY := 2, EARLY := 1};
      kind[i] == AT_DEADLINE -> offset[i] == 0;
      kind[i] == JUST_LATE -> offset[i] inside {[1 : 3]};
      kind[i] == LATE -> offset[i] inside {[4 : 8000]};
      kind[i] == JUST_EARLY -> offset[i] inside {[-3 : -1]};
      kind[i] == EARLY -> offset[i] inside {[-8000 : -4]};
    }
  }

  static function string kind_name(int k);
    case (k)
      AT_DEADLINE: return "at_deadline";
      JUST_LATE: return "just_late";
      LATE: return "late";
      JUST_EARLY: return "just_early";
      EARLY: return "early";
      default: return "?";
    endcase
  endfunction

  function void set_pattern(tba_cfg cfg);
    tx_sf = '0;
    n_events = 0;
    for (int sf = 0; sf < 10; sf++)
      if (cfg.sf_kind(sf) != 2) begin
        tx_sf[sf] = 1'b1;
        if (n_events < N_EVENTS) n_events++;
      end
  endfunction

  function void print(string tag);
    $display("%s rings of %0d entries, %s RB ranges, next bank written %0d cycles into the first frame", tag,
             ring_size, tba_rand_cfg::word(full_range, "full", "random"), commit_delay);
    for (int i = 0; i < n_events; i++)
      $display("%s event %0d: carrier %0d subframe %0d pick %0d, doorbell %s (%0d cycles from the deadline)", tag, i,
               car[i], sf_of[i], sym_pick[i], kind_name(kind[i]), offset[i]);
  endfunction
endclass

// Read latency and back-pressure of the DDR model for one run
class tba_ddr_knobs;
  rand int lat_max;
  rand int lat_min_pct;  // lat_min as a share of the range from 20 to lat_max
  rand int spike_pct;
  rand int ready_pct;
  rand int gap_pct;
  rand int b_lat_max;
  int      lat_min;

  // The specification bounds the read latency at 2 us (983 cycles). lat_min
  // follows in post_randomize, because Verilator fails one draw in ten where
  // two dist fields are also related by a constraint.
  constraint c_latency {
    lat_max inside {[20 : 983]};
    lat_max dist {983 := 2, [20 : 982] :/ 2};
    lat_min_pct inside {[0 : 100]};
    lat_min_pct dist {0 := 2, [1 : 100] :/ 1};
    spike_pct inside {[0 : 10]};
    spike_pct dist {0 := 2, [1 : 10] :/ 1};
  }

  constraint c_backpressure {
    ready_pct inside {[30 : 100]};
    ready_pct dist {100 := 1, [30 : 99] :/ 3};
    gap_pct inside {[0 : 40]};
    gap_pct dist {0 := 1, [1 : 40] :/ 3};
    b_lat_max inside {[2 : 200]};
  }

  function void post_randomize();
    lat_min = 20 + (lat_max - 20) * lat_min_pct / 100;
  endfunction

  function void apply(tba_ddr_model ddr);
    ddr.lat_min = lat_min;
    ddr.lat_max = lat_max;
    ddr.spike_pct = spike_pct;
    ddr.lat_spike = 983;
    ddr.ready_pct = ready_pct;
    ddr.gap_pct = gap_pct;
    ddr.b_lat_min = 2;
    ddr.b_lat_max = b_lat_max;
  endfunction

  function void print(string tag);
    $display("%s DDR: read latency %0d to %0d cycles, %0d %% at 983, ready %0d %%, R gaps %0d %%, B wait 2 to %0d",
             tag, lat_min, lat_max, spike_pct, ready_pct, gap_pct, b_lat_max);
  endfunction
endclass
