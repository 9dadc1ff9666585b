// Two half-band x2 interpolators from 30.72 to 122.88 Msps, time-shared by the eight streams.
module tba_duc
  import tba_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_lock,
    input  bb_beat_t  i_beat,
    output duc_beat_t o_beat,
    output evt_t      o_evt
);

  localparam int unsigned U_W = 20;  // 61.44 Msps sample, s3.16
  localparam int unsigned FRAC_EXTRA = 3;
  localparam int unsigned Y_W = 16;
  localparam int unsigned PAIRS = 3;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned SUM_W = U_W + 1 + COEF_W + 2;
  localparam int unsigned SHIFT = 17 + FRAC_EXTRA;
  localparam int unsigned CENTRE_SHIFT = FRAC_EXTRA;
  localparam int unsigned N_J = CYC_PER_TS / CYC_PER_DAC;  // 122.88 Msps samples per input

  // HB2 reads the hold register of stream s at phase s + 14 (even half) and
  // s + 22 (odd half), so every pair is used before the next input round
  // overwrites it. The output phases follow from DUC_LAT, and the latency
  // contract holds for DUC_LAT from 147 to 154.
  localparam logic [3:0] STEP_OFFSET = 4'd2;
  localparam logic [3:0] LAT_PHASE = 4'(DUC_LAT);

  // Odd-phase coefficients over 2^17, index 0 is the innermost pair
  localparam logic [PAIRS-1:0][COEF_W-1:0] COEF = {18'sd2008, -18'sd14067, 18'sd77601};

  // PHASE TRACKING
  logic [3:0] phase_r;  // output time modulo 16
  logic       synced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r  <= '0;
      synced_r <= 1'b0;
    end else begin
      if (i_beat.valid) begin
        phase_r <= {i_beat.stream, 1'b1};
      end else begin
        phase_r <= phase_r + 4'd1;
      end
      if (i_lock) begin
        synced_r <= 1'b0;
      end else if (i_beat.valid) begin
        synced_r <= 1'b1;
      end else if (!phase_r[0]) begin
        synced_r <= 1'b0;
      end
    end
  end

  // HB1
  logic                       hb1_valid;
  logic        [STREAM_W-1:0] hb1_stream;
  logic                       hb1_gate;
  logic                       hb1_sof;
  logic signed [     U_W-1:0] hb1_even_i;
  logic signed [     U_W-1:0] hb1_even_q;
  logic signed [     U_W-1:0] hb1_odd_i;
  logic signed [     U_W-1:0] hb1_odd_q;

  tba_duc_hb1 #(
      .U_W       (U_W),
      .FRAC_EXTRA(FRAC_EXTRA)
  ) u_hb1 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_lock),
      .i_beat  (i_beat),
      .o_valid (hb1_valid),
      .o_stream(hb1_stream),
      .o_gate  (hb1_gate),
      .o_sof   (hb1_sof),
      .o_even_i(hb1_even_i),
      .o_even_q(hb1_even_q),
      .o_odd_i (hb1_odd_i),
      .o_odd_q (hb1_odd_q)
  );

  // HOLD REGISTERS
  typedef struct packed {
    logic                  gate;
    logic                  sof;
    logic signed [U_W-1:0] q;
    logic signed [U_W-1:0] i;
  } u_t;

  u_t [N_STREAM-1:0] hold_even_r;
  u_t [N_STREAM-1:0] hold_odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_even_r <= '0;
      hold_odd_r  <= '0;
    end else if (i_lock) begin
      hold_even_r <= '0;
      hold_odd_r  <= '0;
    end else if (hb1_valid) begin
      hold_even_r[hb1_stream] <= '{gate: hb1_gate, sof: hb1_sof, q: hb1_even_q, i: hb1_even_i};
      hold_odd_r[hb1_stream]  <= '{gate: hb1_gate, sof: 1'b0, q: hb1_odd_q, i: hb1_odd_i};
    end
  end

  // HB2 STEP SELECT
  // Step k = 8e + s runs stream s on its even (e = 0) or odd (e = 1) HB1 sample.
  logic [         3:0] step;
  logic [STREAM_W-1:0] step_stream;
  logic                step_odd;
  u_t                  step_u_r;
  logic                step_valid_r;
  logic [STREAM_W-1:0] step_stream_r;
  logic                step_odd_r;

  assign step        = phase_r + STEP_OFFSET;
  assign step_stream = step[2:0];
  assign step_odd    = step[3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= synced_r && !i_lock;
    end
  end

  always_ff @(posedge i_clk) begin
    // Zero at a lock, so no value from before it enters the cleared history
    step_u_r      <= i_lock ? '0 : (step_odd ? hold_odd_r[step_stream] : hold_even_r[step_stream]);
    step_stream_r <= step_stream;
    step_odd_r    <= step_odd;
  end

  // HB2
  // One shift per cycle; the step eight cycles back belongs to the same stream.
  u_t                      centre;
  logic signed [SUM_W-1:0] hb2_sum_i;
  logic signed [SUM_W-1:0] hb2_sum_q;
  logic signed [SUM_W-1:0] sum_i_r;
  logic signed [SUM_W-1:0] sum_q_r;

  tba_duc_hb #(
      .DATA_W(U_W),
      .SIDE_W(2),
      .DEPTH (N_STREAM),
      .PAIRS (PAIRS),
      .COEF_W(COEF_W),
      .COEF  (COEF),
      .SUM_W (SUM_W),
      .SHIFT (SHIFT)
  ) u_hb2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_lock),
      .i_shift (1'b1),
      .i_sample(step_u_r),
      .o_centre(centre),
      .o_sum_i (hb2_sum_i),
      .o_sum_q (hb2_sum_q)
  );

  always_ff @(posedge i_clk) begin
    sum_i_r <= hb2_sum_i;
    sum_q_r <= hb2_sum_q;
  end

  // STEP TAGS
  localparam int unsigned TAG_PIPE = 5;  // pre-adder to the adder tree output

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic                odd;
    u_t                  centre;
  } tag_t;

  tag_t [TAG_PIPE-1:0] tag_r;
  logic [TAG_PIPE-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[TAG_PIPE-2:0] & {(TAG_PIPE - 1) {!i_lock}}, step_valid_r && !i_lock};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[TAG_PIPE-2:0], step_stream_r, step_odd_r, centre};
  end

  // ROUND AND SATURATE
  // Saturation is a check of the bits above the output's sign bit
  function automatic logic clipped(logic [SUM_W-Y_W:0] upper);
    return (upper != '0) && (upper != '1);
  endfunction

  function automatic logic signed [Y_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    return clipped(value[SUM_W-1:Y_W-1]) ? {value[SUM_W-1], {(Y_W - 1) {!value[SUM_W-1]}}} :
        value[Y_W-1:0];
  endfunction

  logic signed [SUM_W-1:0] odd_i_full;
  logic signed [SUM_W-1:0] odd_q_full;
  logic signed [SUM_W-1:0] centre_i_full;
  logic signed [SUM_W-1:0] centre_q_full;
  tag_t                    last_tag;

  assign last_tag = tag_r[TAG_PIPE-1];
  assign odd_i_full = sum_i_r >>> SHIFT;
  assign odd_q_full = sum_q_r >>> SHIFT;
  assign centre_i_full = (SUM_W'(last_tag.centre.i) + SUM_W'(2 ** (CENTRE_SHIFT - 1))) >>> CENTRE_SHIFT;
  assign centre_q_full = (SUM_W'(last_tag.centre.q) + SUM_W'(2 ** (CENTRE_SHIFT - 1))) >>> CENTRE_SHIFT;

  logic                   out_valid_r;
  logic    [STREAM_W-1:0] out_stream_r;
  logic                   out_odd_r;
  logic                   out_gate_r;
  logic                   out_sof_r;
  cplx16_t                out_centre_r;
  cplx16_t                out_filtered_r;
  logic                   sat_r;

  logic    [         3:0] clip_any;

  assign clip_any = {
    clipped(odd_i_full[SUM_W-1:Y_W-1]),
    clipped(odd_q_full[SUM_W-1:Y_W-1]),
    clipped(centre_i_full[SUM_W-1:Y_W-1]),
    clipped(centre_q_full[SUM_W-1:Y_W-1])
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      sat_r       <= 1'b0;
    end else begin
      out_valid_r <= live_r[TAG_PIPE-1] && !i_lock;
      sat_r       <= live_r[TAG_PIPE-1] && (clip_any != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    out_stream_r     <= last_tag.stream;
    out_odd_r        <= last_tag.odd;
    out_gate_r       <= last_tag.centre.gate;
    out_sof_r        <= last_tag.centre.sof;
    out_filtered_r.i <= saturate(odd_i_full);
    out_filtered_r.q <= saturate(odd_q_full);
    out_centre_r.i   <= saturate(centre_i_full);
    out_centre_r.q   <= saturate(centre_q_full);
  end

  // OUTPUT REGISTERS PER STREAM AND PHASE
  // The odd HB1 half gives 122.88 Msps samples j = 0, 1 of the previous
  // group, the even half j = 2, 3 of the group before.
  typedef struct packed {
    logic    gate;
    logic    sof;
    cplx16_t iq;
  } z_t;

  z_t [N_STREAM-1:0][N_J-1:0] z_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      z_r <= '0;
    end else if (i_lock) begin
      z_r <= '0;
    end else if (out_valid_r) begin
      z_r[out_stream_r][{
        !out_odd_r, 1'b0
      }] <=
      '{gate: out_gate_r, sof: out_sof_r, iq: out_centre_r};
      z_r[out_stream_r][{
        !out_odd_r, 1'b1
      }] <=
      '{gate: out_gate_r, sof: 1'b0, iq: out_filtered_r};
    end
  end

  // OUTPUT BEAT
  // The beat shown at phase q carries antenna a and sample j with
  // 4j + a = q - DUC_LAT modulo 16.
  logic      [3:0] slot;
  logic      [1:0] slot_ant;
  logic      [1:0] slot_j;
  logic            beat_valid_r;
  duc_beat_t       beat_r;
  evt_t            evt_r;

  assign slot     = phase_r + 4'd1 - LAT_PHASE;
  assign slot_ant = slot[1:0];
  assign slot_j   = slot[3:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= synced_r && !i_lock;
    end
  end

  // The valid bit comes from its own reset register
  always_ff @(posedge i_clk) begin
    beat_r.valid <= 1'b0;
    beat_r.ant   <= slot_ant;
    beat_r.sof   <= z_r[{slot_ant, 1'b0}][slot_j].sof || z_r[{slot_ant, 1'b1}][slot_j].sof;
    beat_r.gate  <= {z_r[{slot_ant, 1'b1}][slot_j].gate, z_r[{slot_ant, 1'b0}][slot_j].gate};
    beat_r.iq[0] <= z_r[{slot_ant, 1'b0}][slot_j].iq;
    beat_r.iq[1] <= z_r[{slot_ant, 1'b1}][slot_j].iq;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r         <= '0;
      evt_r.sat_duc <= sat_r;
    end
  end

  always_comb begin
    o_beat       = beat_r;
    o_beat.valid = beat_valid_r;
  end
  assign o_evt = evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DUC_LAT >= 147 && DUC_LAT <= 154)
    else $fatal(1, "tba_duc: DUC_LAT %0d outside the schedule's range 147 to 154", DUC_LAT);
  end

  a_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (synced_r && i_beat.valid) |-> (phase_r == {i_beat.stream, 1'b0}))
  else $error("tba_duc: beat of stream %0d at phase %0d", i_beat.stream, phase_r);

  a_odd_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat.valid |-> !phase_r[0] || !synced_r)
  else $error("tba_duc: beat on an odd phase");
`endif

endmodule
