// One peak-cancellation stage: peak search, CORDIC excess, four pulse generators per antenna.
module tba_cfr_stage
  import tba_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_lock,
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
  localparam int unsigned MAG_STAGE = 3;  // |x|^2 valid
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
        if (i_lock) tag_r[s].valid <= 1'b0;
      end
    end
  end

  // THRESHOLD PRODUCTS
  // A^2 meets the sample's |x|^2 and K A meets it at the CORDIC excess step
  logic [THRESH_W-1:0] sq_thresh_r;
  logic [THRESH_W-1:0] ka_thresh_r;
  logic [   MAG_W-1:0] thresh_sq_r;
  logic [        21:0] ka_r;

  always_ff @(posedge i_clk) begin
    sq_thresh_r <= thresh_r[tag_r[MAG_STAGE-2].ant][tag_r[MAG_STAGE-2].slot];
    ka_thresh_r <= thresh_r[tag_r[KA_STAGE-2].ant][tag_r[KA_STAGE-2].slot];
    thresh_sq_r <= MAG_W'(sq_thresh_r) * MAG_W'(sq_thresh_r);
    ka_r        <= 22'((32'(ka_thresh_r) * 32'(K_Q12)) >> 10);
  end

  // MAGNITUDE
  logic signed [15:0] mag_i1_r;
  logic signed [15:0] mag_q1_r;
  logic [MAG_W-1:0] sq_i2_r;
  logic [MAG_W-1:0] sq_q2_r;
  logic [MAG_W-1:0] mag3_r;

  always_ff @(posedge i_clk) begin
    mag_i1_r <= i_beat.iq.i;
    mag_q1_r <= i_beat.iq.q;
    sq_i2_r  <= MAG_W'(mag_i1_r * mag_i1_r);
    sq_q2_r  <= MAG_W'(mag_q1_r * mag_q1_r);
    mag3_r   <= sq_i2_r + sq_q2_r;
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
                    && last_r[mag_ant] > mag3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r       <= '0;
      before_r     <= '0;
      above_r      <= '0;
      last_valid_r <= '0;
    end else if (i_lock) begin
      last_r       <= '0;
      before_r     <= '0;
      above_r      <= '0;
      last_valid_r <= '0;
    end else if (mag_valid) begin
      last_r[mag_ant]       <= mag3_r;
      before_r[mag_ant]     <= last_r[mag_ant];
      above_r[mag_ant]      <= mag3_r > thresh_sq_r;
      last_valid_r[mag_ant] <= 1'b1;
    end
  end

  // The decision for sample n is made four cycles after its own |x|^2, so the
  // flag enters the delay at stage MAG_STAGE + 5 for sample n
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = MAG_STAGE + 5; s <= ALLOC_STAGE; s++) peak_r[s] <= 1'b0;
    end else begin
      peak_r[MAG_STAGE+5] <= peak_now && !i_lock;
      for (int s = MAG_STAGE + 6; s <= ALLOC_STAGE; s++) begin
        peak_r[s] <= peak_r[s-1] && !i_lock;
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
    end else if (i_lock) begin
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
  logic signed [CANCEL_W-1:0]            can_i1_r [N_GEN];
  logic signed [CANCEL_W-1:0]            can_q1_r [N_GEN];
  cplx16_t                               tap2_r   [N_GEN];
  logic signed [CANCEL_W-1:0]            can_i2_r [N_GEN];
  logic signed [CANCEL_W-1:0]            can_q2_r [N_GEN];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < N_GEN; g++) begin
      low1_r[g]   <= tap_index[g][2:0];
      on1_r[g]    <= tap_on[g] && i_pulse_loaded[gen_bank[g]];
      // idle generators hold stale values, so their coefficient is forced to zero
      can_i1_r[g] <= tap_on[g] ? gen_r[gen_ant][g].cancel_i : '0;
      can_q1_r[g] <= tap_on[g] ? gen_r[gen_ant][g].cancel_q : '0;
      for (int j = 0; j < 8; j++) begin
        group1_r[g][j] <= i_pulse[gen_bank[g]][{tap_index[g][5:3], 3'(j)}];
      end
      tap2_r[g]   <= on1_r[g] ? group1_r[g][low1_r[g]] : '0;
      can_i2_r[g] <= can_i1_r[g];
      can_q2_r[g] <= can_q1_r[g];
    end
  end

  // PULSE PRODUCTS
  logic signed [PROD_W-1:0] p_ii3_r    [N_GEN];
  logic signed [PROD_W-1:0] p_qq3_r    [N_GEN];
  logic signed [PROD_W-1:0] p_iq3_r    [N_GEN];
  logic signed [PROD_W-1:0] p_qi3_r    [N_GEN];
  logic signed [PROD_W-1:0] p_ii4_r    [N_GEN];
  logic signed [PROD_W-1:0] p_qq4_r    [N_GEN];
  logic signed [PROD_W-1:0] p_iq4_r    [N_GEN];
  logic signed [PROD_W-1:0] p_qi4_r    [N_GEN];
  logic signed [ SUM_W-1:0] term_i5_r  [N_GEN];
  logic signed [ SUM_W-1:0] term_q5_r  [N_GEN];
  logic signed [ SUM_W-1:0] pair_i6_r  [    2];
  logic signed [ SUM_W-1:0] pair_q6_r  [    2];
  logic signed [ SUM_W-1:0] total_i7_r;
  logic signed [ SUM_W-1:0] total_q7_r;
  logic signed [      23:0] corr_i8_r;
  logic signed [      23:0] corr_q8_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < N_GEN; g++) begin
      cplx16_t t;
      t = tap2_r[g];
      p_ii3_r[g]   <= PROD_W'(can_i2_r[g] * t.i);
      p_qq3_r[g]   <= PROD_W'(can_q2_r[g] * t.q);
      p_iq3_r[g]   <= PROD_W'(can_i2_r[g] * t.q);
      p_qi3_r[g]   <= PROD_W'(can_q2_r[g] * t.i);
      p_ii4_r[g]   <= p_ii3_r[g];
      p_qq4_r[g]   <= p_qq3_r[g];
      p_iq4_r[g]   <= p_iq3_r[g];
      p_qi4_r[g]   <= p_qi3_r[g];
      term_i5_r[g] <= SUM_W'(p_ii4_r[g]) - SUM_W'(p_qq4_r[g]);
      term_q5_r[g] <= SUM_W'(p_iq4_r[g]) + SUM_W'(p_qi4_r[g]);
    end
    for (int h = 0; h < 2; h++) begin
      pair_i6_r[h] <= term_i5_r[2*h] + term_i5_r[2*h+1];
      pair_q6_r[h] <= term_q5_r[2*h] + term_q5_r[2*h+1];
    end
    total_i7_r <= pair_i6_r[0] + pair_i6_r[1];
    total_q7_r <= pair_q6_r[0] + pair_q6_r[1];
    // 2^-29 to s2.13, half up
    corr_i8_r  <= 24'((total_i7_r + SUM_W'(32768)) >>> 16);
    corr_q8_r  <= 24'((total_q7_r + SUM_W'(32768)) >>> 16);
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
      beat_r.valid <= add_flags[4] && primed_r[OUT_STAGES-1] && !i_lock;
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
