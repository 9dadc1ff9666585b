// Carrier NCOs and complex mix-down of each antenna sample pair, one stream per cycle.
module tba_ddc_mix
  import tba_pkg::*;
  import tba_rx_pkg::*;
#(
    parameter int unsigned Y_W = 22  // mixed sample, s3.18
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_lock,
    input  logic        [         2:0]       i_cyc,       // schedule time modulo 8
    input  logic        [   N_CAR-1:0][31:0] i_nco_freq,
    // Only the low index bits set the decimation phase
    /* verilator lint_off UNUSEDSIGNAL */
    input  adc_beat_t                        i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             o_live,
    output logic        [STREAM_W-1:0]       o_stream,
    output logic                             o_upper,     // the even sample has idx[1] set
    output logic                             o_sof,
    output logic                             o_aligned,
    output logic signed [     Y_W-1:0]       o_odd_i,
    output logic signed [     Y_W-1:0]       o_odd_q,
    output logic signed [     Y_W-1:0]       o_even_i,
    output logic signed [     Y_W-1:0]       o_even_q
);

  localparam int unsigned TRIG_W = 18;
  localparam int unsigned PROD_W = 16 + TRIG_W;
  localparam int unsigned ROT_SHIFT = 11;  // 2^-16 LSB products to 2^-5 LSB
  localparam int unsigned ROT_W = PROD_W + 1 - ROT_SHIFT;
  localparam int unsigned PAIR_W = PROD_W + 1;

  // The pair of samples n - 1 (odd) and n (even) is mixed stream by stream in
  // the eight cycles that follow it. Times are schedule cycles modulo 8 with
  // the odd beat at 4: the NCOs are fed from 5, the pair is held from 3 and
  // the antenna sample is selected from 3.
  localparam logic [2:0] PAIR_LOAD = 3'd2;
  localparam logic [2:0] SELECT_START = 3'd3;

  // BEAT CAPTURE
  typedef struct packed {
    logic                   live;
    logic                   odd;
    logic                   upper;
    logic                   sof;
    logic                   aligned;
    logic [N_ANT-1:0][31:0] iq;
  } held_t;

  held_t                   in_r;
  logic                    prev_live_r;
  logic                    prev_odd_r;
  logic  [N_ANT-1:0][31:0] prev_iq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r        <= '0;
      prev_live_r <= 1'b0;
      prev_odd_r  <= 1'b0;
      prev_iq_r   <= '0;
    end else if (i_lock) begin
      in_r        <= '0;
      prev_live_r <= 1'b0;
      prev_odd_r  <= 1'b0;
      prev_iq_r   <= '0;
    end else if (i_beat.valid) begin
      in_r <= '{
          live: 1'b1,
          odd: i_beat.idx[0],
          upper: i_beat.idx[1],
          sof: i_beat.sof,
          aligned: i_beat.aligned,
          iq: i_beat.iq
      };
      prev_live_r <= in_r.live;
      prev_odd_r <= in_r.odd;
      prev_iq_r <= in_r.iq;
    end else if (i_cyc[1:0] == 2'd0) begin
      // A missing beat ends the pairs until two beats follow in turn
      in_r.live   <= 1'b0;
      prev_live_r <= 1'b0;
    end
  end

  // PHASE ACCUMULATORS
  // The phase of the even sample is known at the odd beat before it, since a
  // frame marker changes only the increment after its own sample.
  logic                   run_r;
  logic [N_CAR-1:0][31:0] freq_r;
  logic [N_CAR-1:0][31:0] freq_cur;
  logic [N_CAR-1:0][31:0] phase_r;
  logic [N_CAR-1:0][31:0] phi_odd_r;
  logic [N_CAR-1:0][31:0] phi_even_r;
  logic                   first_mark;

  assign first_mark = i_beat.valid && i_beat.sof;
  assign freq_cur   = first_mark ? i_nco_freq : freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      freq_r     <= '0;
      phase_r    <= '0;
      phi_odd_r  <= '0;
      phi_even_r <= '0;
    end else if (i_lock) begin
      run_r      <= 1'b0;
      phase_r    <= '0;
      phi_odd_r  <= '0;
      phi_even_r <= '0;
    end else if (i_beat.valid) begin
      if (first_mark) begin
        run_r  <= 1'b1;
        freq_r <= i_nco_freq;
      end
      for (int c = 0; c < N_CAR; c++) begin
        if (i_beat.idx[0]) begin
          phi_odd_r[c] <= phase_r[c];
          if (run_r) begin
            phi_even_r[c] <= phase_r[c] + freq_r[c];
            phase_r[c]    <= phase_r[c] + freq_r[c];
          end else begin
            phi_even_r[c] <= phase_r[c];
          end
        end else if (run_r || first_mark) begin
          phase_r[c] <= phase_r[c] + freq_cur[c];
        end
      end
    end
  end

  // SINE AND COSINE
  logic                     feed_car;
  logic signed [TRIG_W-1:0] cos_odd;
  logic signed [TRIG_W-1:0] sin_odd;
  logic signed [TRIG_W-1:0] cos_even;
  logic signed [TRIG_W-1:0] sin_even;

  assign feed_car = !i_cyc[0];  // step k = i_cyc - 5 runs carrier k mod 2

  tba_mix_nco u_nco_odd (
      .i_clk  (i_clk),
      .i_phase(phi_odd_r[feed_car]),
      .o_cos  (cos_odd),
      .o_sin  (sin_odd)
  );

  tba_mix_nco u_nco_even (
      .i_clk  (i_clk),
      .i_phase(phi_even_r[feed_car]),
      .o_cos  (cos_even),
      .o_sin  (sin_even)
  );

  // PAIR HOLD
  typedef struct packed {
    logic upper;
    logic sof;
    logic aligned;
  } flags_t;

  logic   [N_ANT-1:0][31:0] pair_odd_r;
  logic   [N_ANT-1:0][31:0] pair_even_r;
  flags_t                   pair_flags_r;
  logic                     pair_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_live_r  <= 1'b0;
      pair_flags_r <= '0;
    end else if (i_lock) begin
      pair_live_r <= 1'b0;
    end else if (i_cyc[2:0] == PAIR_LOAD) begin
      pair_live_r  <= in_r.live && prev_live_r && !in_r.odd && prev_odd_r;
      pair_flags_r <= '{upper: in_r.upper, sof: in_r.sof, aligned: in_r.aligned};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cyc[2:0] == PAIR_LOAD) begin
      pair_odd_r  <= prev_iq_r;
      pair_even_r <= in_r.iq;
    end
  end

  // ANTENNA SELECT
  typedef struct packed {
    logic                live;
    logic [STREAM_W-1:0] stream;
    logic                upper;
    logic                sof;
    logic                aligned;
  } tag_t;

  logic    [STREAM_W-1:0] sel_stream;
  logic    [         1:0] sel_ant;
  tag_t                   sel_tag_r;
  cplx16_t                sel_odd_r;
  cplx16_t                sel_even_r;

  assign sel_stream = i_cyc[2:0] - SELECT_START;
  assign sel_ant    = sel_stream[2:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_tag_r <= '0;
    end else begin
      sel_tag_r <= '{
          live: pair_live_r && !i_lock,
          stream: sel_stream,
          upper: pair_flags_r.upper,
          sof: pair_flags_r.sof,
          aligned: pair_flags_r.aligned
      };
    end
  end

  always_ff @(posedge i_clk) begin
    sel_odd_r  <= pair_odd_r[sel_ant];
    sel_even_r <= pair_even_r[sel_ant];
  end

  // COMPLEX MULTIPLY
  // Mixing down multiplies by cos - j sin.
  logic signed [PROD_W-1:0] prod_r [  2] [4];
  logic signed [PROD_W-1:0] prod2_r[  2] [4];
  logic signed [ ROT_W-1:0] rot_i_r[  2];
  logic signed [ ROT_W-1:0] rot_q_r[  2];
  tag_t                     tag_r  [1:3];
  cplx16_t                  x      [  2];
  logic signed [TRIG_W-1:0] cos_val[  2];
  logic signed [TRIG_W-1:0] sin_val[  2];

  assign x[0]       = sel_odd_r;
  assign x[1]       = sel_even_r;
  assign cos_val[0] = cos_odd;
  assign cos_val[1] = cos_even;
  assign sin_val[0] = sin_odd;
  assign sin_val[1] = sin_even;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 2; e++) begin
      prod_r[e][0] <= PROD_W'(x[e].i * cos_val[e]);
      prod_r[e][1] <= PROD_W'(x[e].q * sin_val[e]);
      prod_r[e][2] <= PROD_W'(x[e].q * cos_val[e]);
      prod_r[e][3] <= PROD_W'(x[e].i * sin_val[e]);
      prod2_r[e]   <= prod_r[e];
      // Truncation at 2^-5 LSB keeps the bias far below the output rounding
      rot_i_r[e]   <= ROT_W'((PAIR_W'(prod2_r[e][0]) + PAIR_W'(prod2_r[e][1])) >>> ROT_SHIFT);
      rot_q_r[e]   <= ROT_W'((PAIR_W'(prod2_r[e][2]) - PAIR_W'(prod2_r[e][3])) >>> ROT_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= 3; s++) begin
        tag_r[s] <= '0;
      end
    end else begin
      tag_r[1] <= sel_tag_r;
      tag_r[2] <= tag_r[1];
      tag_r[3] <= tag_r[2];
      for (int s = 1; s <= 3; s++) begin
        if (i_lock) begin
          tag_r[s].live <= 1'b0;
        end
      end
    end
  end

  assign o_live    = tag_r[3].live;
  assign o_stream  = tag_r[3].stream;
  assign o_upper   = tag_r[3].upper;
  assign o_sof     = tag_r[3].sof;
  assign o_aligned = tag_r[3].aligned;
  assign o_odd_i   = Y_W'(rot_i_r[0]);
  assign o_odd_q   = Y_W'(rot_q_r[0]);
  assign o_even_i  = Y_W'(rot_i_r[1]);
  assign o_even_q  = Y_W'(rot_q_r[1]);

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic fits(logic signed [ROT_W-1:0] value);
    return value == ROT_W'(Y_W'(value));
  endfunction

  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_r[3].live |-> fits(
      rot_i_r[0]
  ) && fits(
      rot_q_r[0]
  ) && fits(
      rot_i_r[1]
  ) && fits(
      rot_q_r[1]
  ))
  else $error("tba_ddc_mix: mixed sample beyond %0d bits", Y_W);

  a_marker_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_beat.valid && i_beat.sof && i_beat.aligned) |-> (i_beat.idx[1:0] == 2'd0))
  else $error("tba_ddc_mix: frame marker on ADC index %0d", i_beat.idx);
`endif

endmodule
