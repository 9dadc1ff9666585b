class tba_rand_cfg extends tba_cfg;
  localparam longint NCO_HALF = 64'sd2147483648;  // fs / 2 = 61.44 MHz as a phase step
  localparam longint RB_HALF = 64'sd3145728;  // 90 kHz, half of one RB, as a phase step

  localparam int PLACE_FREE = 0;
  localparam int PLACE_CLOSEST = 1;
  localparam int PLACE_EDGE = 2;
  localparam int PLACE_BOTH_EDGES = 3;
  localparam int PLACE_CLOSEST_AT_EDGE = 4;

  localparam int CP_NORMAL = 0;
  localparam int CP_EXTENDED = 1;
  localparam int CP_MIXED = 2;

  localparam int TDD_FDD = 0;  // 1 to 7 are the uplink-downlink configurations 0 to 6
  localparam int TDD_FREE = 8;

  rand longint    nco_offset[2];  // signed phase step
  rand int        placement;
  rand bit        edge_car;  // the carrier placed at a band edge
  rand bit        edge_high;  // that edge is the upper one
  rand int        cp_mode[2];
  rand int        tdd_mode;
  rand bit [19:0] tdd_free;
  rand int        special_config;
  rand bit        win_linear[2];

  // groups taken over unchanged from the previous frame
  rand bit        keep_carriers;
  rand bit        keep_cp;
  rand bit        keep_tdd;
  rand bit        keep_window;
  rand bit        keep_delay;
  rand bit        keep_gain;
  tba_rand_cfg    prev;
  bit             follows;

  // TIMER
  constraint c_timer {
    desc_lead dist {tba_pkg::DESC_LEAD_DEFAULT := 1, [tba_pkg::DESC_LEAD_DEFAULT + 1 : 32768] :/ 1};
    desc_lead inside {[tba_pkg::DESC_LEAD_DEFAULT : 32768]};
    sfn_init dist {0 := 1, 1023 := 1, [1 : 1022] :/ 2};
  }

  // CARRIERS
  constraint c_rb {
    foreach (n_rb[c]) n_rb[c] dist {6 := 1, 15 := 1, 25 := 1, 50 := 1, 75 := 1, 100 := 1};
  }

  // Each carrier's occupied band, 180 kHz per RB around its offset, stays
  // inside the 122.88 Msps band, and the two bands do not overlap.
  constraint c_band {
    foreach (nco_offset[c]) {
      nco_offset[c] <= NCO_HALF - RB_HALF * longint'(n_rb[c]);
      nco_offset[c] >= RB_HALF * longint'(n_rb[c]) - NCO_HALF;
    }
  }

  constraint c_spacing {
    nco_offset[1] - nco_offset[0] >= RB_HALF * (longint'(n_rb[0]) + longint'(n_rb[1])) ||
    nco_offset[0] - nco_offset[1] >= RB_HALF * (longint'(n_rb[0]) + longint'(n_rb[1]));
  }

  constraint c_placement {
    placement dist {
      PLACE_FREE := 3,
      PLACE_CLOSEST := 2,
      PLACE_EDGE := 2,
      PLACE_BOTH_EDGES := 1,
      PLACE_CLOSEST_AT_EDGE := 2
    };
    (placement == PLACE_CLOSEST || placement == PLACE_CLOSEST_AT_EDGE) ->
      (nco_offset[1] - nco_offset[0] == RB_HALF * (longint'(n_rb[0]) + longint'(n_rb[1])) ||
       nco_offset[0] - nco_offset[1] == RB_HALF * (longint'(n_rb[0]) + longint'(n_rb[1])));
    (placement == PLACE_EDGE || placement == PLACE_CLOSEST_AT_EDGE) && edge_car == 0 && edge_high ->
      nco_offset[0] == NCO_HALF - RB_HALF * longint'(n_rb[0]);
    (placement == PLACE_EDGE || placement == PLACE_CLOSEST_AT_EDGE) && edge_car == 0 && !edge_high ->
      nco_offset[0] == RB_HALF * longint'(n_rb[0]) - NCO_HALF;
    (placement == PLACE_EDGE || placement == PLACE_CLOSEST_AT_EDGE) && edge_car == 1 && edge_high ->
      nco_offset[1] == NCO_HALF - RB_HALF * longint'(n_rb[1]);
    (placement == PLACE_EDGE || placement == PLACE_CLOSEST_AT_EDGE) && edge_car == 1 && !edge_high ->
      nco_offset[1] == RB_HALF * longint'(n_rb[1]) - NCO_HALF;
    placement == PLACE_BOTH_EDGES && edge_high ->
      (nco_offset[1] == NCO_HALF - RB_HALF * longint'(n_rb[1]) &&
       nco_offset[0] == RB_HALF * longint'(n_rb[0]) - NCO_HALF);
    placement == PLACE_BOTH_EDGES && !edge_high ->
      (nco_offset[0] == NCO_HALF - RB_HALF * longint'(n_rb[0]) &&
       nco_offset[1] == RB_HALF * longint'(n_rb[1]) - NCO_HALF);
  }

  constraint c_gain {
    foreach (gain[i]) {
      gain[i] inside {[16'h4000 : 16'h8000]};
      gain[i] dist {16'h4000 := 1, 16'h8000 := 1, [16'h4001 : 16'h7FFF] :/ 3};
    }
  }

  // CYCLIC PREFIX
  constraint c_cp {
    foreach (cp_mode[c]) {
      cp_mode[c] dist {CP_NORMAL := 1, CP_EXTENDED := 1, CP_MIXED := 3};
      cp_mode[c] == CP_NORMAL -> cp_mask[c] == 10'h000;
      cp_mode[c] == CP_EXTENDED -> cp_mask[c] == 10'h3FF;
      cp_mode[c] == CP_MIXED -> (cp_mask[c] != 10'h000 && cp_mask[c] != 10'h3FF);
    }
  }

  // TDD
  // A free pattern keeps subframe 0 downlink or special, so the run goes on
  // sending across the frame boundary.
  constraint c_tdd {
    tdd_mode dist {TDD_FDD := 2, [1 : 7] :/ 5, TDD_FREE := 2};
    tdd_free[1:0] inside {2'd0, 2'd1};
    special_config dist {0 := 1, 1 := 1, 2 := 1, 3 := 1};
    special_config == 0 -> (dwpts_norm == 6592 && dwpts_ext == 7680);
    special_config == 1 -> (dwpts_norm == 19760 && dwpts_ext == 20480);
    special_config == 2 -> (dwpts_norm == 21952 && dwpts_ext == 23040);
    special_config == 3 -> (dwpts_norm == 24144 && dwpts_ext == 25600);
  }

  // WINDOW, DELAY
  constraint c_window {
    foreach (win_len[c]) win_len[c] dist {0 := 2, 64 := 1, [1 : 63] :/ 2};
  }

  constraint c_delay {
    foreach (ant_delay[a]) ant_delay[a] dist {0 := 1, 63 := 1, [1 : 62] :/ 3};
  }

  // FRAME TO FRAME
  constraint c_keep {
    !follows -> (!keep_carriers && !keep_cp && !keep_tdd && !keep_window && !keep_delay && !keep_gain);
  }

  function new(tba_rand_cfg prev = null);
    super.new();
    this.prev = prev;
    follows = (prev != null);
  endfunction

  // Uplink-downlink configurations of the frame structure, subframes 0 to 9
  static function string ul_dl_pattern(int index);
    case (index)
      0: return "DSUUUDSUUU";
      1: return "DSUUDDSUUD";
      2: return "DSUDDDSUDD";
      3: return "DSUUUDDDDD";
      4: return "DSUUDDDDDD";
      5: return "DSUDDDDDDD";
      default: return "DSUUUDSUUD";
    endcase
  endfunction

  function bit [19:0] tdd_bits();
    bit [19:0] w = '0;
    if (tdd_mode == TDD_FREE) return tdd_free;
    if (tdd_mode == TDD_FDD) return w;
    for (int sf = 0; sf < 10; sf++) begin
      byte letter = ul_dl_pattern(tdd_mode - 1).getc(sf);
      w[2*sf+:2] = (letter == "S") ? 2'd1 : (letter == "U") ? 2'd2 : 2'd0;
    end
    return w;
  endfunction

  function longint limit(int c);
    return NCO_HALF - RB_HALF * longint'(n_rb[c]);
  endfunction

  function void post_randomize();
    if (prev != null) begin
      advance = prev.advance;
      desc_lead = prev.desc_lead;
      sfn_init = prev.sfn_init;
      if (keep_carriers) begin
        n_rb = prev.n_rb;
        nco_offset = prev.nco_offset;
        placement = prev.placement;
        edge_car = prev.edge_car;
        edge_high = prev.edge_high;
      end
      if (keep_cp) begin
        cp_mode = prev.cp_mode;
        cp_mask = prev.cp_mask;
      end
      if (keep_tdd) begin
        tdd_mode = prev.tdd_mode;
        tdd_free = prev.tdd_free;
        special_config = prev.special_config;
        dwpts_norm = prev.dwpts_norm;
        dwpts_ext = prev.dwpts_ext;
      end
      if (keep_window) begin
        win_len = prev.win_len;
        win_linear = prev.win_linear;
      end
      if (keep_delay) ant_delay = prev.ant_delay;
      if (keep_gain) gain = prev.gain;
    end
    fill();
  endfunction

  // Register values that follow from the drawn fields
  function void fill();
    bit [19:0] w = tdd_bits();
    car_en = '{1, 1};
    cfr_bypass = 2'b11;
    foreach (tdd[sf]) tdd[sf] = w[2*sf+:2];
    for (int c = 0; c < 2; c++) begin
      nco[c] = nco_offset[c][31:0];
      fft_shift[c] = shift_for(n_rb[c]);
      if (win_linear[c]) set_window_linear(c, int'(win_len[c]));
      else set_window(c, int'(win_len[c]));
    end
  endfunction

  static function string placement_name(int p);
    case (p)
      PLACE_FREE: return "free";
      PLACE_CLOSEST: return "closest";
      PLACE_EDGE: return "edge";
      PLACE_BOTH_EDGES: return "both_edges";
      PLACE_CLOSEST_AT_EDGE: return "closest_at_edge";
      default: return "?";
    endcase
  endfunction

  function string tdd_name();
    string s = "";
    if (tdd_mode == TDD_FDD) return "FDD";
    for (int sf = 0; sf < 10; sf++) s = {s, (tdd[sf] == 2'd0) ? "D" : (tdd[sf] == 2'd1) ? "S" : "U"};
    if (tdd_mode == TDD_FREE) return {"free ", s};
    return $sformatf("configuration %0d %s", tdd_mode - 1, s);
  endfunction

  // Through string arguments, because one simulator pads the shorter literal
  // of a conditional operator with blanks
  static function string word(bit which, string if_set, string if_clear);
    if (which) return if_set;
    return if_clear;
  endfunction

  // One line per group, for the log
  function void print(string tag);
    $display("%s timer: desc_lead %0d, sfn_init %0d", tag, desc_lead, sfn_init);
    $display("%s carriers: %0d and %0d RBs, offsets %0d (%.4f MHz) and %0d (%.4f MHz), placement %s, edge carrier %0d %s",
             tag, n_rb[0], n_rb[1], nco_offset[0], nco_offset[0] * 122.88 / 4294967296.0, nco_offset[1],
             nco_offset[1] * 122.88 / 4294967296.0, placement_name(placement), edge_car,
             word(edge_high, "upper", "lower"));
    $display("%s cp: modes %0d and %0d, masks %03h and %03h", tag, cp_mode[0], cp_mode[1], cp_mask[0], cp_mask[1]);
    $display("%s tdd: %s, special configuration %0d (DwPTS %0d and %0d Ts)", tag, tdd_name(), special_config,
             dwpts_norm, dwpts_ext);
    $display("%s window: %0d %s and %0d %s taps", tag, win_len[0], word(win_linear[0], "linear", "raised-cosine"),
             win_len[1], word(win_linear[1], "linear", "raised-cosine"));
    $display("%s delays: %0d %0d %0d %0d, gains: %04h %04h %04h %04h %04h %04h %04h %04h", tag, ant_delay[0],
             ant_delay[1], ant_delay[2], ant_delay[3], gain[0], gain[1], gain[2], gain[3], gain[4], gain[5], gain[6],
             gain[7]);
    if (follows)
      $display("%s kept from the previous frame: carriers %0d, cp %0d, tdd %0d, window %0d, delays %0d, gains %0d",
               tag, keep_carriers, keep_cp, keep_tdd, keep_window, keep_delay, keep_gain);
  endfunction
endclass
