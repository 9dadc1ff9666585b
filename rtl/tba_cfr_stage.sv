// One peak-cancellation stage: peak search, CORDIC excess, four pulse generators per antenna.
module tba_cfr_stage
  import tba_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_lock,          // stage input side
    input  logic                                        i_lock_late,     // one cycle later
    input  logic      [     15:0]                       i_thresh,        // frame bank, s2.13 units
    input  logic                                        i_bypass,        // frame bank
    input  logic      [BANKS-1:0][PULSE_TAPS-1:0][31:0] i_pulse,         // pulse banks, s1.14
    input  logic      [BANKS-1:0][     TAP_W-1:0]       i_pulse_last,    // length - 1 per bank
    input  logic      [BANKS-1:0]                       i_pulse_loaded,
    input  logic                                        i_latest,        // latest complete bank
    input  ant_beat_t                                   i_beat,
    output ant_beat_t                                   o_beat,
    output logic                                        o_skip,
    output logic                                        o_sat
);

  localparam int unsigned N_GEN = 4;
  localparam int unsigned GEN_W = 2;
  localparam int unsigned THRESH_W = 16;
  localparam int unsigned SLOTS = 2;  // settings of the current and the previous frame
  localparam int unsigned K_W = 8;  // signed tap counter
  localparam int unsigned MAG_W = 32;
  localparam int unsigned CANCEL_W = 20;
  localparam int unsigned PROD_W = 36;
  localparam int unsigned SUM_W = 40;
  localparam int unsigned CORDIC_LAT = 29;
  localparam int unsigned KA_STAGE = 13;
  localparam int unsigned MAG_STAGE = 5;  // |x|^2 valid
  localparam int unsigned SQ_READ_STAGE = 2;  // threshold slot read for A^2
  localparam int unsigned ALLOC_STAGE = 32;
  localparam int unsigned LEAD = 32;  // samples from allocation to the generator stage
  localparam int unsigned GEN_STAGE = ALLOC_STAGE + 4 * LEAD;
  localparam int unsigned OUT_STAGES = 9;  // generator stage to stage output
  localparam int unsigned ADD_STAGE = GEN_STAGE + OUT_STAGES - 1;
  // A delay line's output shows its input DEPTH + 1 cycles later
  localparam logic [14:0] K_Q12 = 15'd6745;  // CORDIC gain in u1.12

  typedef struct packed {
    logic       valid;
    logic [1:0] ant;
    logic       sof;
    logic       bypass;
    logic       slot;
  } tag_t;

  // FRAME SETTINGS PER ANTENNA
  // A marker at the stage input writes threshold and pulse bank into the
  // antenna's other slot, and its samples carry the slot index down the
  // pipeline. The old slot stays intact for samples still in flight, since
  // the same antenna brings its next marker only a frame later. Until the
  // first marker after a lock every sample rewrites the current slot, so
  // the stage follows the latest settings.
  logic [N_ANT-1:0]                          seen_r;
  logic [N_ANT-1:0]                          slot_r;
  logic [N_ANT-1:0]                          bypass_r;
  logic [N_ANT-1:0][SLOTS-1:0][THRESH_W-1:0] thresh_r;
  logic [N_ANT-1:0][SLOTS-1:0]               bank_r;
  logic                                      take_new;
  logic                                      slot_in;
  logic                                      bypass_in;

  assign take_new  = i_beat.sof || !seen_r[i_beat.ant];
  assign slot_in   = slot_r[i_beat.ant] ^ i_beat.sof;
  assign bypass_in = take_new ? i_bypass : bypass_r[i_beat.ant];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r   <= '0;
      slot_r   <= '0;
      bypass_r <= '0;
      bank_r   <= '0;
    end else if (i_lock) begin
      seen_r <= '0;
    end else if (i_beat.valid && take_new) begin
      seen_r[i_beat.ant]          <= seen_r[i_beat.ant] || i_beat.sof;
      slot_r[i_beat.ant]          <= slot_in;
      bypass_r[i_beat.ant]        <= i_bypass;
      bank_r[i_beat.ant][slot_in] <= i_latest;
    end
  end

  // Threshold slots are always written by a sample before it reads them
  always_ff @(posedge i_clk) begin
    if (i_beat.valid && !i_lock && take_new) thresh_r[i_beat.ant][slot_in] <= i_thresh;
  end

  // INPUT TAGS
  // Tags run beside the input up to the allocation stage; the generator stage
  // takes its tag from the delayed sample stream.
  tag_t tag_r[1:ALLOC_STAGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= ALLOC_STAGE; s++) tag_r[s] <= '0;
    end else begin
      tag_r[1] <= '{
          valid: i_beat.valid && !i_lock,
          ant: i_beat.ant,
          sof: i_beat.sof,
          bypass: bypass_in,
          slot: slot_in
      };
      for (int s = 2; s <= ALLOC_STAGE; s++) begin
        tag_r[s] <= tag_r[s-1];
        if (i_lock_late) tag_r[s].valid <= 1'b0;
      end
    end
  end

  // THRESHOLD PRODUCTS
  // A^2 meets the sample's |x|^2 and K A meets it at the CORDIC excess step.
  // Both are built from byte-wide partial products in the cycle of the slot
  // read and summed in the next one.
  localparam int unsigned KA_PART_W = 8 + $bits(K_Q12);
  logic [ THRESH_W-1:0] sq_thresh;
  logic [ THRESH_W-1:0] ka_thresh;
  logic [         15:0] thresh_hh_r;  // upper byte squared
  logic [         15:0] thresh_hl_r;  // upper byte x lower byte
  logic [         15:0] thresh_ll_r;  // lower byte squared
  logic [KA_PART_W-1:0] ka_hi_r;  // upper byte x K
  logic [KA_PART_W-1:0] ka_lo_r;  // lower byte x K
  logic [    MAG_W-1:0] thresh_sq3_r;
  logic [    MAG_W-1:0] thresh_sq4_r;
  logic [    MAG_W-1:0] thresh_sq_r;
  logic [         21:0] ka_r;

  assign sq_thresh = thresh_r[tag_r[SQ_READ_STAGE-1].ant][tag_r[SQ_READ_STAGE-1].slot];
  assign ka_thresh = thresh_r[tag_r[KA_STAGE-2].ant][tag_r[KA_STAGE-2].slot];

  always_ff @(posedge i_clk) begin
    thresh_hh_r  <= sq_thresh[15:8] * sq_thresh[15:8];
    thresh_hl_r  <= sq_thresh[15:8] * sq_thresh[7:0];
    thresh_ll_r  <= sq_thresh[7:0] * sq_thresh[7:0];
    thresh_sq3_r <= {thresh_hh_r, thresh_ll_r} + (MAG_W'(thresh_hl_r) << 9);
    thresh_sq4_r <= thresh_sq3_r;
    thresh_sq_r  <= thresh_sq4_r;
    ka_hi_r      <= KA_PART_W'(ka_thresh[15:8]) * KA_PART_W'(K_Q12);
    ka_lo_r      <= KA_PART_W'(ka_thresh[7:0]) * KA_PART_W'(K_Q12);
    ka_r         <= 22'(((32'(ka_hi_r) << 8) + 32'(ka_lo_r)) >> 10);
  end

  // MAGNITUDE
  // The squares are built from byte-wide partial products, and the sum of
  // the squares runs in a low half one cycle ahead of the high half.
  logic signed [15:0] mag_x1_r[2];  // I and Q
  logic signed [15:0] mag_hh2_r[2];  // signed upper byte squared
  logic signed [15:0] mag_hl2_r[2];  // signed upper byte x unsigned lower byte
  logic [15:0] mag_ll2_r[2];  // lower byte squared
  logic [MAG_W-1:0] sq3_r[2];
  logic [MAG_W/2:0] mag_lo4_r;  // with carry
  logic [MAG_W/2-1:0] sq_hi4_r[2];
  logic [MAG_W-1:0] mag5_r;

  always_ff @(posedge i_clk) begin
    mag_x1_r[0] <= i_beat.iq.i;
    mag_x1_r[1] <= i_beat.iq.q;
    for (int c = 0; c < 2; c++) begin
      mag_hh2_r[c] <= 16'($signed(mag_x1_r[c][15:8]) * $signed(mag_x1_r[c][15:8]));
      mag_hl2_r[c] <= 16'($signed(mag_x1_r[c][15:8]) * $signed({1'b0, mag_x1_r[c][7:0]}));
      mag_ll2_r[c] <= mag_x1_r[c][7:0] * mag_x1_r[c][7:0];
      sq3_r[c]     <= {mag_hh2_r[c], mag_ll2_r[c]} + (MAG_W'(mag_hl2_r[c]) << 9);
      sq_hi4_r[c]  <= sq3_r[c][MAG_W-1:MAG_W/2];
    end
    mag_lo4_r <= {1'b0, sq3_r[0][MAG_W/2-1:0]} + {1'b0, sq3_r[1][MAG_W/2-1:0]};
    mag5_r <= {
      sq_hi4_r[0] + sq_hi4_r[1] + (MAG_W / 2)'(mag_lo4_r[MAG_W/2]), mag_lo4_r[MAG_W/2-1:0]
    };
  end

  // PEAK SEARCH
  // Sample n of an antenna is a peak when |x(n)|^2 > A^2, |x(n)|^2 >= |x(n-1)|^2
  // and |x(n)|^2 > |x(n+1)|^2; the decision is made when n + 1 arrives.
  logic mag_valid;
  logic [1:0] mag_ant;
  logic [N_ANT-1:0][MAG_W-1:0] last_r;  // |x(n)|^2
  logic [N_ANT-1:0][MAG_W-1:0] before_r;  // |x(n-1)|^2
  logic [N_ANT-1:0] above_r;  // |x(n)|^2 > A^2 with the threshold of n
  logic [N_ANT-1:0] last_valid_r;
  logic peak_now;
  logic peak_r[MAG_STAGE+5:ALLOC_STAGE];

  assign mag_valid = tag_r[MAG_STAGE].valid;
  assign mag_ant = tag_r[MAG_STAGE].ant;
  assign peak_now = mag_valid && last_valid_r[mag_ant] && above_r[mag_ant]
                    && last_r[mag_ant] >= before_r[mag_ant]
                    && last_r[mag_ant] > mag5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r       <= '0;
      before_r     <= '0;
      above_r      <= '0;
      last_valid_r <= '0;
    end else if (i_lock_late) begin
      last_r       <= '0;
      before_r     <= '0;
      above_r      <= '0;
      last_valid_r <= '0;
    end else if (mag_valid) begin
      last_r[mag_ant]       <= mag5_r;
      before_r[mag_ant]     <= last_r[mag_ant];
      above_r[mag_ant]      <= mag5_r > thresh_sq_r;
      last_valid_r[mag_ant] <= 1'b1;
    end
  end

  // The decision for sample n is made four cycles after its own |x|^2, so the
  // flag enters the delay at stage MAG_STAGE + 5 for sample n
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = MAG_STAGE + 5; s <= ALLOC_STAGE; s++) peak_r[s] <= 1'b0;
    end else begin
      peak_r[MAG_STAGE+5] <= peak_now && !i_lock_late;
      for (int s = MAG_STAGE + 6; s <= ALLOC_STAGE; s++) begin
        peak_r[s] <= peak_r[s-1] && !i_lock_late;
      end
    end
  end

  // EXCESS AND PHASE
  logic signed [CANCEL_W-1:0] cancel_i;
  logic signed [CANCEL_W-1:0] cancel_q;
  logic signed [CANCEL_W-1:0] cancel_i_r[CORDIC_LAT+1:ALLOC_STAGE];
  logic signed [CANCEL_W-1:0] cancel_q_r[CORDIC_LAT+1:ALLOC_STAGE];

  tba_cfr_cordic u_cordic (
      .i_clk     (i_clk),
      .i_x       (i_beat.iq),
      .i_ka      (ka_r),
      .o_cancel_i(cancel_i),
      .o_cancel_q(cancel_q)
  );

  always_ff @(posedge i_clk) begin
    cancel_i_r[CORDIC_LAT+1] <= cancel_i;
    cancel_q_r[CORDIC_LAT+1] <= cancel_q;
    for (int s = CORDIC_LAT + 2; s <= ALLOC_STAGE; s++) begin
      cancel_i_r[s] <= cancel_i_r[s-1];
      cancel_q_r[s] <= cancel_q_r[s-1];
    end
  end

  // DELAYED SAMPLE STREAM
  // The flags carry valid, antenna, gate, marker and the bypass bit chosen at
  // the input, so the output never applies a bypass change to an old frame.
  localparam int unsigned FLAG_W = 6;
  localparam int unsigned FLAG_DEPTH = GEN_STAGE - 1;
  localparam int unsigned DATA_DEPTH = ADD_STAGE - 1;
  logic [FLAG_W-1:0] flags_in;
  logic [FLAG_W-1:0] flags_gen;
  logic [      31:0] data_add;
  logic [       8:0] prime_r;
  logic              primed;

  assign flags_in = {bypass_in, i_beat.valid && !i_lock, i_beat.ant, i_beat.gate, i_beat.sof};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prime_r <= '0;
    end else if (!primed) begin
      prime_r <= prime_r + 1'b1;
    end
  end

  // The flag delay line is not reset, so its output counts only once filled
  assign primed = prime_r == 9'(FLAG_DEPTH + 1);

  tba_delay_line #(
      .WIDTH(FLAG_W),
      .DEPTH(FLAG_DEPTH)
  ) u_flag_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_rst_n),
      .i_data (flags_in),
      .o_data (flags_gen)
  );

  tba_delay_line #(
      .WIDTH(32),
      .DEPTH(DATA_DEPTH)
  ) u_data_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_rst_n),
      .i_data (i_beat.iq),
      .o_data (data_add)
  );

  // PULSE GENERATORS
  typedef struct packed {
    logic                       bank;
    logic signed [K_W-1:0]      k;
    logic signed [CANCEL_W-1:0] cancel_i;
    logic signed [CANCEL_W-1:0] cancel_q;
  } gen_t;

  logic                               alloc_valid;
  logic        [      1:0]            alloc_ant;
  logic                               alloc_bypass;
  logic                               alloc_bank;
  logic                               gen_valid;
  logic        [      1:0]            gen_ant;
  logic        [N_ANT-1:0][N_GEN-1:0] gen_active_r;
  gen_t                               gen_r        [N_ANT] [N_GEN];
  logic        [N_GEN-1:0]            free;
  logic        [GEN_W-1:0]            pick;
  logic                               take;
  logic                               skip;
  logic signed [  K_W-1:0]            k_start;
  logic signed [  K_W-1:0]            k_last       [BANKS];
  logic                               tap_on       [N_GEN];
  logic                               gen_bank     [N_GEN];
  logic                               step_valid;
  logic        [      1:0]            step_ant;
  logic        [TAP_W-1:0]            tap_index    [N_GEN];

  assign alloc_valid = tag_r[ALLOC_STAGE].valid;
  assign alloc_ant = tag_r[ALLOC_STAGE].ant;
  assign alloc_bypass = tag_r[ALLOC_STAGE].bypass;
  assign alloc_bank = bank_r[alloc_ant][tag_r[ALLOC_STAGE].slot];
  assign gen_valid = flags_gen[4] && primed;
  assign gen_ant = flags_gen[3:2];

  // Generators step in the slots of either end, so a pulse keeps its place
  // when a stream starts (only allocations arrive) or drains (only samples)
  assign step_valid = gen_valid || alloc_valid;
  assign step_ant = gen_valid ? gen_ant : alloc_ant;
  // Tap 0 belongs to sample n - (len - 1) / 2; the state written now is used
  // at the next generator slot of the antenna, sample n - LEAD + 1
  assign k_start = $signed(K_W'(i_pulse_last[alloc_bank] >> 1)) - $signed(K_W'(LEAD - 1));

  // A generator keeps the bank of its peak, so the length comes with it
  always_comb begin
    for (int b = 0; b < BANKS; b++) k_last[b] = $signed(K_W'(i_pulse_last[b]));
  end

  always_comb begin
    for (int g = 0; g < N_GEN; g++) free[g] = !gen_active_r[alloc_ant][g];
    pick = '0;
    for (int g = N_GEN - 1; g >= 0; g--) begin
      if (free[g]) pick = GEN_W'(g);
    end
    take = alloc_valid && peak_r[ALLOC_STAGE] && !alloc_bypass && (|free);
    skip = alloc_valid && peak_r[ALLOC_STAGE] && !alloc_bypass && !(|free);
    for (int g = 0; g < N_GEN; g++) begin
      gen_bank[g] = gen_r[gen_ant][g].bank;
      tap_on[g] = gen_valid && gen_active_r[gen_ant][g] && gen_r[gen_ant][g].k >= 0
                  && gen_r[gen_ant][g].k <= k_last[gen_bank[g]];
      tap_index[g] = tap_on[g] ? TAP_W'(gen_r[gen_ant][g].k) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= '0;
    end else if (i_lock_late) begin
      gen_active_r <= '0;
    end else begin
      if (step_valid) begin
        for (int g = 0; g < N_GEN; g++) begin
          if (gen_active_r[step_ant][g]
              && gen_r[step_ant][g].k >= k_last[gen_r[step_ant][g].bank]) begin
            gen_active_r[step_ant][g] <= 1'b0;
          end
        end
      end
      if (take) begin
        gen_active_r[alloc_ant][pick] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_valid) begin
      for (int g = 0; g < N_GEN; g++) begin
        gen_r[step_ant][g].k <= gen_r[step_ant][g].k + K_W'(1);
      end
    end
    if (take) begin
      gen_r[alloc_ant][pick].bank     <= alloc_bank;
      gen_r[alloc_ant][pick].k        <= k_start;
      gen_r[alloc_ant][pick].cancel_i <= cancel_i_r[ALLOC_STAGE];
      gen_r[alloc_ant][pick].cancel_q <= cancel_q_r[ALLOC_STAGE];
    end
  end

  // TAP LOOKUP
  // The tap choice is split over two stages: bank and upper index, then the
  // lower index. A tap of an idle generator or of a bank never loaded reads
  // as zero, so no stale table word reaches the products.
  logic        [   N_GEN-1:0][7:0][31:0] group1_r;
  logic        [   N_GEN-1:0][2:0]       low1_r;
  logic        [   N_GEN-1:0]            on1_r;
  logic signed [CANCEL_W-1:0]            can_i1_r    [N_GEN];
  logic signed [CANCEL_W-1:0]            can_q1_r    [N_GEN];
  cplx16_t                               tap2_r      [N_GEN];
  // The Q cancellation value is multiplied by the negated tap, so that every
  // tap register feeds a single product. A plain copy would be merged with
  // the original by synthesis.
  logic signed [        16:0]            tap_neg_i2_r[N_GEN];
  logic signed [        16:0]            tap_neg_q2_r[N_GEN];
  logic signed [CANCEL_W-1:0]            can_i2_r    [N_GEN];
  logic signed [CANCEL_W-1:0]            can_q2_r    [N_GEN];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < N_GEN; g++) begin
      cplx16_t tap;
      tap = on1_r[g] ? group1_r[g][low1_r[g]] : '0;
      low1_r[g]   <= tap_index[g][2:0];
      on1_r[g]    <= tap_on[g] && i_pulse_loaded[gen_bank[g]];
      // idle generators hold stale values, so their coefficient is forced to zero
      can_i1_r[g] <= tap_on[g] ? gen_r[gen_ant][g].cancel_i : '0;
      can_q1_r[g] <= tap_on[g] ? gen_r[gen_ant][g].cancel_q : '0;
      for (int j = 0; j < 8; j++) begin
        group1_r[g][j] <= i_pulse[gen_bank[g]][{tap_index[g][5:3], 3'(j)}];
      end
      tap2_r[g] <= tap;
      tap_neg_i2_r[g] <= -17'(tap.i);
      tap_neg_q2_r[g] <= -17'(tap.q);
      can_i2_r[g] <= can_i1_r[g];
      can_q2_r[g] <= can_q1_r[g];
    end
  end

  // PULSE PRODUCTS
  // Each product is formed from four partial products, the halves of the
  // cancellation value times the bytes of the tap. The sums after them run in
  // a low part of 16 bits one cycle ahead of the high part, which takes the
  // low part's carry, so that no carry chain is longer than 24 bits. Of the
  // low total only bit 15 is kept, as the rounding carry.
  localparam int unsigned N_PROD = 4;  // ii, -qq, iq, -qi
  localparam int unsigned HALF_W = CANCEL_W / 2;
  localparam int unsigned PART_W = HALF_W + 8;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned PROD_HIGH_W = PROD_W - LOW_W;
  localparam int unsigned SUM_HIGH_W = SUM_W - LOW_W;
  localparam int unsigned P_II = 0;
  localparam int unsigned P_QQ = 1;
  localparam int unsigned P_IQ = 2;
  localparam int unsigned P_QI = 3;

  logic signed [PART_W-1:0] part_ll3_r[N_GEN][N_PROD];  // unsigned halves
  logic signed [PART_W-1:0] part_lh3_r[N_GEN][N_PROD];  // low cancel half x high tap byte
  logic signed [PART_W-1:0] part_hl3_r[N_GEN][N_PROD];  // high cancel half x low tap byte
  logic signed [PART_W-1:0] part_hh3_r[N_GEN][N_PROD];  // signed halves
  logic [LOW_W+1:0] prod_lo4_r[N_GEN][N_PROD];  // with a carry of two bits
  logic [PART_W-LOW_W-1:0] top_ll4_r[N_GEN][N_PROD];
  logic signed [PART_W-8-1:0] top_lh4_r[N_GEN][N_PROD];
  logic signed [PART_W-(LOW_W-HALF_W)-1:0] top_hl4_r[N_GEN][N_PROD];
  logic signed [PART_W-1:0] top_hh4_r[N_GEN][N_PROD];
  logic signed [PROD_HIGH_W-1:0] prod_hi5_r[N_GEN][N_PROD];
  logic [LOW_W:0] term_i_lo5_r[N_GEN];
  logic [LOW_W:0] term_q_lo5_r[N_GEN];
  logic [SUM_HIGH_W-1:0] term_i_hi6_r[N_GEN];
  logic [SUM_HIGH_W-1:0] term_q_hi6_r[N_GEN];
  logic [LOW_W:0] pair_i_lo6_r[2];
  logic [LOW_W:0] pair_q_lo6_r[2];
  logic [SUM_HIGH_W-1:0] pair_i_hi7_r[2];
  logic [SUM_HIGH_W-1:0] pair_q_hi7_r[2];
  logic [1:0] round_i7_r;  // total carry out of the low part, total bit 15
  logic [1:0] round_q7_r;
  logic signed [23:0] corr_i8_r;
  logic signed [23:0] corr_q8_r;

  logic signed [HALF_W:0] mul_cancel_lo[N_GEN][N_PROD];  // zero-extended
  logic signed [HALF_W-1:0] mul_cancel_hi[N_GEN][N_PROD];
  logic signed [8:0] mul_tap_lo[N_GEN][N_PROD];  // zero-extended
  logic signed [8:0] mul_tap_hi[N_GEN][N_PROD];

  always_comb begin
    for (int g = 0; g < N_GEN; g++) begin
      logic signed [CANCEL_W-1:0] cancel[N_PROD];
      logic signed [16:0] tap[N_PROD];
      cancel[P_II] = can_i2_r[g];
      cancel[P_QQ] = can_q2_r[g];
      cancel[P_IQ] = can_i2_r[g];
      cancel[P_QI] = can_q2_r[g];
      tap[P_II]    = 17'(tap2_r[g].i);
      tap[P_QQ]    = tap_neg_q2_r[g];
      tap[P_IQ]    = 17'(tap2_r[g].q);
      tap[P_QI]    = tap_neg_i2_r[g];
      for (int p = 0; p < N_PROD; p++) begin
        mul_cancel_lo[g][p] = {1'b0, cancel[p][HALF_W-1:0]};
        mul_cancel_hi[g][p] = cancel[p][CANCEL_W-1:HALF_W];
        mul_tap_lo[g][p]    = {1'b0, tap[p][7:0]};
        mul_tap_hi[g][p]    = tap[p][16:8];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < N_GEN; g++) begin
      // partial products
      for (int p = 0; p < N_PROD; p++) begin
        part_ll3_r[g][p] <= PART_W'(mul_tap_lo[g][p] * mul_cancel_lo[g][p]);
        part_lh3_r[g][p] <= PART_W'(mul_tap_hi[g][p] * mul_cancel_lo[g][p]);
        part_hl3_r[g][p] <= PART_W'(mul_tap_lo[g][p] * mul_cancel_hi[g][p]);
        part_hh3_r[g][p] <= PART_W'(mul_tap_hi[g][p] * mul_cancel_hi[g][p]);
      end

      // products, low part then high part
      for (int p = 0; p < N_PROD; p++) begin
        prod_lo4_r[g][p] <= (LOW_W + 2)'(part_ll3_r[g][p][LOW_W-1:0])
                            + (LOW_W + 2)'({part_lh3_r[g][p][7:0], 8'd0})
                            + (LOW_W + 2)'({part_hl3_r[g][p][LOW_W-HALF_W-1:0], HALF_W'(0)});
        top_ll4_r[g][p] <= part_ll3_r[g][p][PART_W-1:LOW_W];
        top_lh4_r[g][p] <= part_lh3_r[g][p][PART_W-1:8];
        top_hl4_r[g][p] <= part_hl3_r[g][p][PART_W-1:LOW_W-HALF_W];
        top_hh4_r[g][p] <= part_hh3_r[g][p];
        prod_hi5_r[g][p] <= PROD_HIGH_W'(top_ll4_r[g][p]) + PROD_HIGH_W'(top_lh4_r[g][p])
                            + PROD_HIGH_W'(top_hl4_r[g][p]) + (PROD_HIGH_W'(top_hh4_r[g][p]) << 2)
                            + PROD_HIGH_W'(prod_lo4_r[g][p][LOW_W+1:LOW_W]);
      end

      // terms, low part then high part
      term_i_lo5_r[g] <= {1'b0, prod_lo4_r[g][P_II][LOW_W-1:0]}
                         + {1'b0, prod_lo4_r[g][P_QQ][LOW_W-1:0]};
      term_q_lo5_r[g] <= {1'b0, prod_lo4_r[g][P_IQ][LOW_W-1:0]}
                         + {1'b0, ~prod_lo4_r[g][P_QI][LOW_W-1:0]} + (LOW_W + 1)'(1);
      term_i_hi6_r[g] <= SUM_HIGH_W'(prod_hi5_r[g][P_II]) + SUM_HIGH_W'(prod_hi5_r[g][P_QQ])
                         + SUM_HIGH_W'(term_i_lo5_r[g][LOW_W]);
      term_q_hi6_r[g] <= SUM_HIGH_W'(prod_hi5_r[g][P_IQ]) + ~SUM_HIGH_W'(prod_hi5_r[g][P_QI])
                         + SUM_HIGH_W'(term_q_lo5_r[g][LOW_W]);
    end

    // pairs, low part then high part
    for (int h = 0; h < 2; h++) begin
      pair_i_lo6_r[h] <= {1'b0, term_i_lo5_r[2*h][LOW_W-1:0]}
                         + {1'b0, term_i_lo5_r[2*h+1][LOW_W-1:0]};
      pair_q_lo6_r[h] <= {1'b0, term_q_lo5_r[2*h][LOW_W-1:0]}
                         + {1'b0, term_q_lo5_r[2*h+1][LOW_W-1:0]};
      pair_i_hi7_r[h] <= term_i_hi6_r[2*h] + term_i_hi6_r[2*h+1]
                         + SUM_HIGH_W'(pair_i_lo6_r[h][LOW_W]);
      pair_q_hi7_r[h] <= term_q_hi6_r[2*h] + term_q_hi6_r[2*h+1]
                         + SUM_HIGH_W'(pair_q_lo6_r[h][LOW_W]);
    end

    // total and rounding, 2^-29 to s2.13, half up
    round_i7_r <= 2'(({1'b0, pair_i_lo6_r[0][LOW_W-1:0]}
                      + {1'b0, pair_i_lo6_r[1][LOW_W-1:0]}) >> (LOW_W - 1));
    round_q7_r <= 2'(({1'b0, pair_q_lo6_r[0][LOW_W-1:0]}
                      + {1'b0, pair_q_lo6_r[1][LOW_W-1:0]}) >> (LOW_W - 1));
    corr_i8_r  <= pair_i_hi7_r[0] + pair_i_hi7_r[1]
                  + SUM_HIGH_W'(round_i7_r[1]) + SUM_HIGH_W'(round_i7_r[0]);
    corr_q8_r  <= pair_q_hi7_r[0] + pair_q_hi7_r[1]
                  + SUM_HIGH_W'(round_q7_r[1]) + SUM_HIGH_W'(round_q7_r[0]);
  end

  // FLAGS TO THE ADD STAGE
  logic [FLAG_W-1:0] flags_r [1:OUT_STAGES-1];
  logic              primed_r[1:OUT_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s < OUT_STAGES; s++) begin
        flags_r[s]  <= '0;
        primed_r[s] <= 1'b0;
      end
    end else begin
      flags_r[1]  <= flags_gen;
      primed_r[1] <= primed;
      for (int s = 2; s < OUT_STAGES; s++) begin
        flags_r[s]  <= flags_r[s-1];
        primed_r[s] <= primed_r[s-1];
      end
    end
  end

  // SUBTRACT AND SATURATE
  logic        [FLAG_W-1:0] add_flags;
  cplx16_t                  add_x;
  logic signed [      24:0] out_i;
  logic signed [      24:0] out_q;
  logic                     sat_i;
  logic                     sat_q;
  ant_beat_t                beat_r;
  logic                     sat_r;
  logic                     skip_r;

  assign add_flags = flags_r[OUT_STAGES-1];
  assign add_x = data_add;
  assign out_i = 25'(add_x.i) - 25'(corr_i8_r);
  assign out_q = 25'(add_x.q) - 25'(corr_q8_r);
  assign sat_i = !add_flags[5] && (out_i > 25'sd32767 || out_i < -25'sd32768);
  assign sat_q = !add_flags[5] && (out_q > 25'sd32767 || out_q < -25'sd32768);

  function automatic logic signed [15:0] clamp16(input logic signed [24:0] value);
    if (value > 25'sd32767) return 16'sh7FFF;
    if (value < -25'sd32768) return -16'sh8000;
    return value[15:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      sat_r  <= 1'b0;
      skip_r <= 1'b0;
    end else begin
      beat_r.valid <= add_flags[4] && primed_r[OUT_STAGES-1] && !i_lock_late;
      beat_r.ant   <= add_flags[3:2];
      beat_r.gate  <= add_flags[1];
      beat_r.sof   <= add_flags[0];
      beat_r.iq    <= add_flags[5] ? add_x : '{q: clamp16(out_q), i: clamp16(out_i)};
      sat_r        <= add_flags[4] && primed_r[OUT_STAGES-1] && (sat_i || sat_q);
      skip_r       <= skip;
    end
  end

  assign o_beat = beat_r;
  assign o_skip = skip_r;
  assign o_sat  = sat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ADD_STAGE + 1 == CFR_STAGE_LAT)
    else
      $fatal(1, "tba_cfr_stage: pipeline length %0d does not match CFR_STAGE_LAT", ADD_STAGE + 1);
    assert (LEAD >= PULSE_TAPS / 2)
    else $fatal(1, "tba_cfr_stage: allocation lead too short for the longest pulse");
  end

  // Allocation and generator slots serve the same antenna in the same cycle
  a_slot_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (alloc_valid && gen_valid) |-> alloc_ant == gen_ant)
  else $error("tba_cfr_stage: allocation and generator slots out of step");

  a_gen_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !gen_active_r[alloc_ant][pick])
  else $error("tba_cfr_stage: busy generator allocated");

  // Banks in force at an antenna or held by a running pulse, checked
  // against the bank that a table load writes
  logic [BANKS-1:0] bank_busy;

  always_comb begin
    bank_busy = '0;
    for (int a = 0; a < N_ANT; a++) begin
      if (seen_r[a]) bank_busy[bank_r[a][slot_r[a]]] = 1'b1;
      for (int g = 0; g < N_GEN; g++) begin
        if (gen_active_r[a][g]) bank_busy[gen_r[a][g].bank] = 1'b1;
      end
    end
  end
`endif

endmodule
