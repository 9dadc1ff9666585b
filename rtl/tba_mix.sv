// Carrier NCOs, complex mix, stream gain, gated carrier sum and antenna delay.
module tba_mix
  import tba_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_lock,
    // The frame bank is shared by all units and only a few fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  duc_beat_t i_beat,
    output ant_beat_t o_beat,
    output evt_t      o_evt
);

  localparam int unsigned NCO_LAT = 7;
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned CMUL_W = 35;  // s2.13 times s1.16
  localparam int unsigned ROT_W = 22;  // rotated sample, 2^-17 units
  localparam int unsigned ROT_SHIFT = 12;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GPROD_W = 39;
  localparam int unsigned SUM_W = 40;
  localparam int unsigned OUT_SHIFT = 19;  // 2^-32 to 2^-13
  localparam int unsigned ROUND_W = SUM_W - OUT_SHIFT;
  localparam int unsigned PIPE_LAT = NCO_LAT + 6;  // tag stages up to the rounding stage

  typedef struct packed {
    logic             valid;
    logic [1:0]       ant;
    logic [N_CAR-1:0] gate;
    logic             sof;
  } tag_t;

  // PHASE ACCUMULATORS
  // The accumulators hold zero from the lock to the first frame marker, so
  // sample 0 of the first frame has phase 0; afterwards every sample adds the
  // increment of its own frame.
  logic                   freq_seen_r;
  logic [N_CAR-1:0][31:0] freq_r;
  logic [N_CAR-1:0][31:0] freq_cur;
  logic [N_CAR-1:0][31:0] phase_r;
  logic                   run_r;
  logic                   first_marker;

  assign first_marker = i_beat.valid && i_beat.sof && i_beat.ant == 2'd0;
  assign freq_cur = (first_marker || !freq_seen_r) ? i_cfg.nco_freq : freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_seen_r <= 1'b0;
      freq_r      <= '0;
      phase_r     <= '0;
      run_r       <= 1'b0;
    end else if (i_lock) begin
      phase_r <= '0;
      run_r   <= 1'b0;
    end else if (i_beat.valid) begin
      if (first_marker) begin
        freq_seen_r <= 1'b1;
        freq_r      <= i_cfg.nco_freq;
        run_r       <= 1'b1;
      end
      if (i_beat.ant == 2'd3 && (run_r || first_marker)) begin
        for (int c = 0; c < N_CAR; c++) begin
          phase_r[c] <= phase_r[c] + freq_cur[c];
        end
      end
    end
  end

  // SINE AND COSINE
  logic signed [TRIG_W-1:0] cos_val[N_CAR];
  logic signed [TRIG_W-1:0] sin_val[N_CAR];

  for (genvar c = 0; c < N_CAR; c++) begin : g_nco
    tba_mix_nco u_nco (
        .i_clk  (i_clk),
        .i_phase(phase_r[c]),
        .o_cos  (cos_val[c]),
        .o_sin  (sin_val[c])
    );
  end

  // TAG AND SAMPLE PIPELINE
  tag_t                              tag_r[1:PIPE_LAT];
  logic [NCO_LAT:1][N_CAR-1:0][31:0] iq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= PIPE_LAT; s++) begin
        tag_r[s] <= '0;
      end
    end else begin
      tag_r[1].valid <= i_beat.valid && !i_lock;
      tag_r[1].ant   <= i_beat.ant;
      tag_r[1].gate  <= i_beat.gate;
      tag_r[1].sof   <= i_beat.sof;
      for (int s = 2; s <= PIPE_LAT; s++) begin
        tag_r[s] <= tag_r[s-1];
        if (i_lock) begin
          tag_r[s].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    iq_r[1] <= i_beat.iq;
    for (int s = 2; s <= NCO_LAT; s++) begin
      iq_r[s] <= iq_r[s-1];
    end
  end

  // COMPLEX MULTIPLY
  logic signed [CMUL_W-1:0] prod_ii_r[N_CAR];
  logic signed [CMUL_W-1:0] prod_qq_r[N_CAR];
  logic signed [CMUL_W-1:0] prod_iq_r[N_CAR];
  logic signed [CMUL_W-1:0] prod_qi_r[N_CAR];
  logic signed [CMUL_W-1:0] prod_ii2_r[N_CAR];
  logic signed [CMUL_W-1:0] prod_qq2_r[N_CAR];
  logic signed [CMUL_W-1:0] prod_iq2_r[N_CAR];
  logic signed [CMUL_W-1:0] prod_qi2_r[N_CAR];
  logic signed [ROT_W-1:0] rot_i_r[N_CAR];
  logic signed [ROT_W-1:0] rot_q_r[N_CAR];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CAR; c++) begin
      cplx16_t x;
      x = iq_r[NCO_LAT][c];
      prod_ii_r[c]  <= CMUL_W'(x.i * cos_val[c]);
      prod_qq_r[c]  <= CMUL_W'(x.q * sin_val[c]);
      prod_iq_r[c]  <= CMUL_W'(x.i * sin_val[c]);
      prod_qi_r[c]  <= CMUL_W'(x.q * cos_val[c]);
      prod_ii2_r[c] <= prod_ii_r[c];
      prod_qq2_r[c] <= prod_qq_r[c];
      prod_iq2_r[c] <= prod_iq_r[c];
      prod_qi2_r[c] <= prod_qi_r[c];
      // Truncation at 2^-17 keeps the bias below the final rounding step
      rot_i_r[c]    <= ROT_W'((prod_ii2_r[c] - prod_qq2_r[c]) >>> ROT_SHIFT);
      rot_q_r[c]    <= ROT_W'((prod_iq2_r[c] + prod_qi2_r[c]) >>> ROT_SHIFT);
    end
  end

  // STREAM GAIN
  localparam int unsigned GAIN_STAGE = NCO_LAT + 3;
  logic        [   N_ANT-1:0]             gain_seen_r;
  logic        [N_STREAM-1:0][GAIN_W-1:0] gain_r;
  logic        [   N_CAR-1:0][GAIN_W-1:0] gain_sel;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                                   gain_tag;  // gate is used two stages later
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ GPROD_W-1:0]             gprod_i_r                                  [N_CAR];
  logic signed [ GPROD_W-1:0]             gprod_q_r                                  [N_CAR];
  logic signed [ GPROD_W-1:0]             gprod_i2_r                                 [N_CAR];
  logic signed [ GPROD_W-1:0]             gprod_q2_r                                 [N_CAR];

  assign gain_tag = tag_r[GAIN_STAGE];

  always_comb begin
    for (int c = 0; c < N_CAR; c++) begin
      if (gain_tag.sof || !gain_seen_r[gain_tag.ant]) begin
        gain_sel[c] = i_cfg.gain[2*gain_tag.ant+c];
      end else begin
        gain_sel[c] = gain_r[2*gain_tag.ant+c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_seen_r <= '0;
      gain_r      <= '0;
    end else if (gain_tag.valid && gain_tag.sof) begin
      gain_seen_r[gain_tag.ant] <= 1'b1;
      for (int c = 0; c < N_CAR; c++) begin
        gain_r[2*gain_tag.ant+c] <= i_cfg.gain[2*gain_tag.ant+c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CAR; c++) begin
      gprod_i_r[c]  <= GPROD_W'(rot_i_r[c] * $signed({1'b0, gain_sel[c]}));
      gprod_q_r[c]  <= GPROD_W'(rot_q_r[c] * $signed({1'b0, gain_sel[c]}));
      gprod_i2_r[c] <= gprod_i_r[c];
      gprod_q2_r[c] <= gprod_q_r[c];
    end
  end

  // GATED CARRIER SUM
  localparam int unsigned SUM_STAGE = GAIN_STAGE + 2;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                    sum_tag;  // only the gates are used here
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum_i_r;
  logic signed [SUM_W-1:0] sum_q_r;

  assign sum_tag = tag_r[SUM_STAGE];

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] part_i[N_CAR];
    logic signed [SUM_W-1:0] part_q[N_CAR];
    for (int c = 0; c < N_CAR; c++) begin
      part_i[c] = sum_tag.gate[c] ? SUM_W'(gprod_i2_r[c]) : '0;
      part_q[c] = sum_tag.gate[c] ? SUM_W'(gprod_q2_r[c]) : '0;
    end
    sum_i_r <= part_i[0] + part_i[1];
    sum_q_r <= part_q[0] + part_q[1];
  end

  // ROUND AND SATURATE
  localparam int unsigned ROUND_STAGE = SUM_STAGE + 1;
  localparam logic signed [SUM_W-1:0] HALF_LSB = SUM_W'(1) <<< (OUT_SHIFT - 1);
  tag_t                      round_tag;
  logic signed [ROUND_W-1:0] round_i;
  logic signed [ROUND_W-1:0] round_q;
  logic                      sat_i;
  logic                      sat_q;
  ant_beat_t                 sum_beat_r;
  logic                      sat_r;

  function automatic logic signed [15:0] clamp16(input logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(32767)) return 16'sh7FFF;
    if (value < -ROUND_W'(32768)) return -16'sh8000;
    return value[15:0];
  endfunction

  assign round_tag = tag_r[ROUND_STAGE];
  assign round_i = ROUND_W'((sum_i_r + HALF_LSB) >>> OUT_SHIFT);
  assign round_q = ROUND_W'((sum_q_r + HALF_LSB) >>> OUT_SHIFT);
  assign sat_i = (round_i > ROUND_W'(32767)) || (round_i < -ROUND_W'(32768));
  assign sat_q = (round_q > ROUND_W'(32767)) || (round_q < -ROUND_W'(32768));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_beat_r <= '0;
      sat_r      <= 1'b0;
    end else begin
      sum_beat_r.valid <= round_tag.valid && !i_lock;
      sum_beat_r.ant   <= round_tag.ant;
      sum_beat_r.gate  <= |round_tag.gate;
      sum_beat_r.sof   <= round_tag.sof;
      sum_beat_r.iq.i  <= clamp16(round_i);
      sum_beat_r.iq.q  <= clamp16(round_q);
      sat_r            <= round_tag.valid && (sat_i || sat_q);
    end
  end

  // ANTENNA DELAY
  tba_mix_delay u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_lock (i_lock),
      .i_delay(i_cfg.ant_delay),
      .i_beat (sum_beat_r),
      .o_beat (o_beat)
  );

  always_comb begin
    o_evt         = '0;
    o_evt.sat_mix = sat_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ROUND_STAGE + 3 == MIX_LAT)
    else $fatal(1, "tba_mix: pipeline length %0d does not match MIX_LAT", ROUND_STAGE + 3);
  end
`endif

endmodule
