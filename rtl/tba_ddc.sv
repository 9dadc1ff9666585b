// Down-conversion of the four antennas into eight 30.72 Msps streams.
module tba_ddc
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_lock,
    // The frame bank is shared by all units and only the NCO words and gains are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  adc_beat_t i_beat,
    output rx_beat_t  o_beat,
    output rx_evt_t   o_evt
);

  localparam int unsigned Y_W = 22;  // mixed sample, s3.18
  localparam int unsigned U_W = 22;  // h1 output, s3.18
  localparam int unsigned V_W = 23;  // h2 output, s4.18
  localparam int unsigned COEF_W = 18;
  localparam int unsigned SUM_W = 42;
  localparam int unsigned FLAG_W = 2;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GPROD_W = V_W + GAIN_W + 1;
  localparam int unsigned OUT_SHIFT = 20;  // 2^-5 LSB times u1.15 gain
  localparam int unsigned ROUND_W = GPROD_W - OUT_SHIFT;

  // h1 and h2 odd-phase taps over 2^18, index 0 is the innermost pair
  localparam logic [2:0][COEF_W-1:0] H1_COEF = {18'sd2005, -18'sd14070, 18'sd77601};
  localparam logic [5:0][COEF_W-1:0] H2_COEF = {
    -18'sd178, 18'sd1001, -18'sd3384, 18'sd9017, -18'sd22407, 18'sd81487
  };

  // h2 reads stream k at schedule time 6 + 2k, after both of its h1 samples
  // arrived (odd at 13 + k, even at 5 + k of the next round) and before the
  // next odd one (13 + k). Stream 7 meets the last cycle of that window.
  localparam logic [3:0] H2_START = 4'd6;

  // SCHEDULE
  // Time modulo 16 from the beat with idx[1:0] = 0. Every beat sets it, so
  // the schedule follows the ADC cadence.
  logic [3:0] cyc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cyc_r <= '0;
    end else if (i_beat.valid) begin
      cyc_r <= {i_beat.idx[1:0], 2'b01};
    end else begin
      cyc_r <= cyc_r + 4'd1;
    end
  end

  // MIX
  typedef struct packed {
    logic                upper;   // h1 output on idx[1:0] = 0
    logic [STREAM_W-1:0] stream;
  } h1_tag_t;

  logic                     mix_live;
  h1_tag_t                  mix_tag;
  logic        [FLAG_W-1:0] mix_flags;
  logic signed [   Y_W-1:0] mix_odd_i;
  logic signed [   Y_W-1:0] mix_odd_q;
  logic signed [   Y_W-1:0] mix_even_i;
  logic signed [   Y_W-1:0] mix_even_q;

  tba_ddc_mix #(
      .Y_W(Y_W)
  ) u_mix (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_lock    (i_lock),
      .i_cyc     (cyc_r[2:0]),
      .i_nco_freq(i_cfg.nco_freq),
      .i_beat    (i_beat),
      .o_live    (mix_live),
      .o_stream  (mix_tag.stream),
      .o_upper   (mix_tag.upper),
      .o_sof     (mix_flags[1]),
      .o_aligned (mix_flags[0]),
      .o_odd_i   (mix_odd_i),
      .o_odd_q   (mix_odd_q),
      .o_even_i  (mix_even_i),
      .o_even_q  (mix_even_q)
  );

  // H1
  logic                     u_live;
  h1_tag_t                  u_tag;
  logic        [FLAG_W-1:0] u_flags;
  logic signed [   U_W-1:0] u_i;
  logic signed [   U_W-1:0] u_q;

  tba_ddc_hb #(
      .DATA_W(Y_W),
      .OUT_W (U_W),
      .FLAG_W(FLAG_W),
      .TAG_W ($bits(h1_tag_t)),
      .DEPTH (N_STREAM),
      .PAIRS (3),
      .COEF_W(COEF_W),
      .COEF  (H1_COEF),
      .SUM_W (SUM_W)
  ) u_h1 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_lock),
      .i_step  (1'b1),
      .i_live  (mix_live),
      .i_tag   (mix_tag),
      .i_flags (mix_flags),
      .i_odd_i (mix_odd_i),
      .i_odd_q (mix_odd_q),
      .i_even_i(mix_even_i),
      .i_even_q(mix_even_q),
      .o_live  (u_live),
      .o_tag   (u_tag),
      .o_flags (u_flags),
      .o_i     (u_i),
      .o_q     (u_q)
  );

  // HOLD REGISTERS
  // hold_r[1] keeps the samples on idx[1:0] = 0 (the h2 centres), hold_r[0]
  // those on idx[1:0] = 2. A read empties the entry and a write in the same
  // cycle wins. An empty entry enters h2 as zero, which is its value at the
  // start of a run, so a step is live when either of its samples is fresh.
  typedef struct packed {
    logic [FLAG_W-1:0]     flags;
    logic signed [U_W-1:0] q;
    logic signed [U_W-1:0] i;
  } u_t;

  u_t   [         1:0][N_STREAM-1:0] hold_r;
  logic [         1:0][N_STREAM-1:0] full_r;

  logic [STREAM_W-1:0]               step_stream;
  logic                              step_slot;
  logic [         3:0]               step_time;

  assign step_time   = cyc_r - H2_START;
  assign step_stream = step_time[3:1];
  assign step_slot   = !step_time[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else if (i_lock) begin
      full_r <= '0;
    end else begin
      if (step_slot) begin
        full_r[0][step_stream] <= 1'b0;
        full_r[1][step_stream] <= 1'b0;
      end
      if (u_live) begin
        full_r[u_tag.upper][u_tag.stream] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if (i_lock) begin
      hold_r <= '0;
    end else if (u_live) begin
      hold_r[u_tag.upper][u_tag.stream] <= '{flags: u_flags, q: u_q, i: u_i};
    end
  end

  // H2 STEP
  logic                       step_valid_r;
  logic                       step_live_r;
  logic        [STREAM_W-1:0] step_stream_r;
  logic signed [     U_W-1:0] step_odd_i_r;
  logic signed [     U_W-1:0] step_odd_q_r;
  u_t                         step_even_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
      step_live_r  <= 1'b0;
    end else begin
      step_valid_r <= step_slot && !i_lock;
      step_live_r  <= step_slot && !i_lock && (full_r[0][step_stream] || full_r[1][step_stream]);
    end
  end

  always_ff @(posedge i_clk) begin
    step_stream_r <= step_stream;
    step_odd_i_r  <= full_r[0][step_stream] ? hold_r[0][step_stream].i : '0;
    step_odd_q_r  <= full_r[0][step_stream] ? hold_r[0][step_stream].q : '0;
    step_even_r   <= full_r[1][step_stream] ? hold_r[1][step_stream] : '0;
  end

  // H2
  logic                       v_live;
  logic        [STREAM_W-1:0] v_stream;
  logic        [  FLAG_W-1:0] v_flags;
  logic signed [     V_W-1:0] v_i;
  logic signed [     V_W-1:0] v_q;

  tba_ddc_hb #(
      .DATA_W(U_W),
      .OUT_W (V_W),
      .FLAG_W(FLAG_W),
      .TAG_W (STREAM_W),
      .DEPTH (N_STREAM),
      .PAIRS (6),
      .COEF_W(COEF_W),
      .COEF  (H2_COEF),
      .SUM_W (SUM_W)
  ) u_h2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_lock),
      .i_step  (step_valid_r),
      .i_live  (step_live_r),
      .i_tag   (step_stream_r),
      .i_flags (step_even_r.flags),
      .i_odd_i (step_odd_i_r),
      .i_odd_q (step_odd_q_r),
      .i_even_i(step_even_r.i),
      .i_even_q(step_even_r.q),
      .o_live  (v_live),
      .o_tag   (v_stream),
      .o_flags (v_flags),
      .o_i     (v_i),
      .o_q     (v_q)
  );

  // STREAM GAIN
  // Each stream takes its gain at its own frame marker, so the samples of
  // the old frame still in the pipeline keep the old gain.
  typedef struct packed {
    logic                live;
    logic [STREAM_W-1:0] stream;
    logic [FLAG_W-1:0]   flags;
  } out_tag_t;

  logic        [N_STREAM-1:0]             gain_seen_r;
  logic        [N_STREAM-1:0][GAIN_W-1:0] gain_r;
  logic                                   v_sof;
  logic        [  GAIN_W-1:0]             gain_sel_r;
  logic signed [     V_W-1:0]             gv_i_r;
  logic signed [     V_W-1:0]             gv_q_r;
  out_tag_t                               gtag_r      [1:3];

  assign v_sof = v_flags[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_seen_r <= '0;
      gain_r      <= '0;
    end else if (i_lock) begin
      gain_seen_r <= '0;
    end else if (v_live && v_sof) begin
      gain_seen_r[v_stream] <= 1'b1;
      gain_r[v_stream]      <= i_cfg.gain[v_stream];
    end
  end

  always_ff @(posedge i_clk) begin
    if (v_sof || !gain_seen_r[v_stream]) begin
      gain_sel_r <= i_cfg.gain[v_stream];
    end else begin
      gain_sel_r <= gain_r[v_stream];
    end
    gv_i_r <= v_i;
    gv_q_r <= v_q;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= 3; s++) begin
        gtag_r[s] <= '0;
      end
    end else begin
      gtag_r[1] <= '{live: v_live && !i_lock, stream: v_stream, flags: v_flags};
      gtag_r[2] <= gtag_r[1];
      gtag_r[3] <= gtag_r[2];
      for (int s = 1; s <= 3; s++) begin
        if (i_lock) begin
          gtag_r[s].live <= 1'b0;
        end
      end
    end
  end

  logic signed [GPROD_W-1:0] gprod_i_r;
  logic signed [GPROD_W-1:0] gprod_q_r;
  logic signed [GPROD_W-1:0] gprod_i2_r;
  logic signed [GPROD_W-1:0] gprod_q2_r;

  always_ff @(posedge i_clk) begin
    gprod_i_r  <= GPROD_W'(gv_i_r * $signed({1'b0, gain_sel_r}));
    gprod_q_r  <= GPROD_W'(gv_q_r * $signed({1'b0, gain_sel_r}));
    gprod_i2_r <= gprod_i_r;
    gprod_q2_r <= gprod_q_r;
  end

  // ROUND AND SATURATE
  localparam logic signed [GPROD_W-1:0] HALF_LSB = GPROD_W'(1) <<< (OUT_SHIFT - 1);
  logic signed [ROUND_W-1:0] round_i;
  logic signed [ROUND_W-1:0] round_q;
  logic                      sat_i;
  logic                      sat_q;
  out_tag_t                  last_tag;
  logic                      beat_valid_r;
  rx_beat_t                  beat_r;
  logic                      sat_r;

  assign last_tag = gtag_r[3];
  assign round_i  = ROUND_W'((gprod_i2_r + HALF_LSB) >>> OUT_SHIFT);
  assign round_q  = ROUND_W'((gprod_q2_r + HALF_LSB) >>> OUT_SHIFT);
  assign sat_i    = out_of_s16(SAT_IN_W'(round_i));
  assign sat_q    = out_of_s16(SAT_IN_W'(round_q));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      sat_r        <= 1'b0;
    end else begin
      beat_valid_r <= last_tag.live && !i_lock;
      sat_r        <= last_tag.live && !i_lock && (sat_i || sat_q);
    end
  end

  // The valid bit comes from its own reset register
  always_ff @(posedge i_clk) begin
    beat_r.valid   <= 1'b0;
    beat_r.stream  <= last_tag.stream;
    beat_r.sof     <= last_tag.flags[1];
    beat_r.aligned <= last_tag.flags[0];
    beat_r.iq.i    <= sat_s16(SAT_IN_W'(round_i));
    beat_r.iq.q    <= sat_s16(SAT_IN_W'(round_q));
  end

  always_comb begin
    o_beat        = beat_r;
    o_beat.valid  = beat_valid_r;
    o_evt         = '0;
    o_evt.sat_ddc = sat_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The schedule checks hold once the beats keep one phase for a while; an
  // unlocked ADC port may move its phase at every valid.
  localparam int unsigned STEADY = 160;
  int unsigned steady_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steady_r <= 0;
    end else if (i_beat.valid ? (cyc_r != {i_beat.idx[1:0], 2'b00}) : (cyc_r[1:0] == 2'd0)) begin
      steady_r <= 0;
    end else if (steady_r < STEADY) begin
      steady_r <= steady_r + 1;
    end
  end

  a_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_beat.valid && i_beat.aligned && $past(
      i_beat.valid, 4
  ) && $past(
      i_beat.aligned, 4
  ) && !$past(
      i_lock, 1
  ) && !$past(
      i_lock, 2
  ) && !$past(
      i_lock, 3
  ) && !$past(
      i_lock, 4
  )) |-> (cyc_r == {i_beat.idx[1:0], 2'b00}))
  else $error("tba_ddc: beat with idx %0d at schedule time %0d", i_beat.idx, cyc_r);

  a_h1_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (steady_r == STEADY && u_live) |-> (cyc_r == (u_tag.upper ? 4'd5 : 4'd13) + 4'(u_tag.stream)))
  else $error("tba_ddc: h1 output of stream %0d at schedule time %0d", u_tag.stream, cyc_r);

  a_h2_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (steady_r == STEADY && step_slot && full_r[0][step_stream]) |-> full_r[1][step_stream])
  else $error("tba_ddc: h2 step of stream %0d without its centre sample", step_stream);

  a_out_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (steady_r == STEADY && o_beat.valid) |-> (cyc_r == 4'd2 + {o_beat.stream, 1'b0}))
  else $error("tba_ddc: stream %0d leaves at schedule time %0d", o_beat.stream, cyc_r);
`endif

endmodule
