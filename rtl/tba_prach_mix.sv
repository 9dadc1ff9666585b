// PRACH mix-down of each stream sample by its occasion phase, paired into half-band steps.
module tba_prach_mix
  import tba_pkg::*;
  import tba_rx_pkg::*;
#(
    parameter int unsigned Y_W = 22  // mixed sample, 5 bits below the s2.13 LSB
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_valid,
    input  logic        [STREAM_W-1:0] i_stream,
    input  logic                       i_odd,      // odd Ts index
    input  logic                       i_upper,    // Ts index bit 1
    input  logic                       i_start,    // first CP sample of an occasion
    input  logic        [        31:0] i_phase,
    input  cplx16_t                    i_iq,
    output logic                       o_step,
    output logic        [STREAM_W:0]   o_tag,      // {upper, stream} of the even sample
    output logic                       o_start,
    output logic signed [     Y_W-1:0] o_odd_i,
    output logic signed [     Y_W-1:0] o_odd_q,
    output logic signed [     Y_W-1:0] o_even_i,
    output logic signed [     Y_W-1:0] o_even_q
);

  localparam int unsigned TRIG_W = 18;
  localparam int unsigned PROD_W = 16 + TRIG_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned ROT_SHIFT = 11;  // 2^-16 LSB products to 2^-5 LSB
  localparam int unsigned ROT_W = SUM_W - ROT_SHIFT;
  localparam int unsigned NCO_LAT = 7;
  localparam int unsigned LAT = NCO_LAT + 3;

  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic                odd;
    logic                upper;
    logic                start;
  } tag_t;

  // SINE AND COSINE
  logic signed [TRIG_W-1:0] cos_val;
  logic signed [TRIG_W-1:0] sin_val;

  tba_mix_nco u_nco (
      .i_clk  (i_clk),
      .i_phase(i_phase),
      .o_cos  (cos_val),
      .o_sin  (sin_val)
  );

  // SAMPLE AND TAG DELAY
  tag_t    tag_r[1:LAT];
  cplx16_t x_r  [1:NCO_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= LAT; s++) begin
        tag_r[s] <= '0;
      end
    end else begin
      tag_r[1] <= '{
          valid: i_valid && !i_clear,
          stream: i_stream,
          odd: i_odd,
          upper: i_upper,
          start: i_start
      };
      for (int s = 2; s <= LAT; s++) begin
        tag_r[s] <= tag_r[s-1];
      end
      if (i_clear) begin
        for (int s = 2; s <= LAT; s++) begin
          tag_r[s].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    x_r[1] <= i_iq;
    for (int s = 2; s <= NCO_LAT; s++) begin
      x_r[s] <= x_r[s-1];
    end
  end

  // COMPLEX MULTIPLY
  // Mixing down multiplies by cos - j sin.
  logic signed [PROD_W-1:0] prod_r [4];
  logic signed [PROD_W-1:0] prod2_r[4];
  logic signed [ ROT_W-1:0] rot_i_r;
  logic signed [ ROT_W-1:0] rot_q_r;
  cplx16_t                  x;

  assign x = x_r[NCO_LAT];

  always_ff @(posedge i_clk) begin
    prod_r[0] <= PROD_W'(x.i * cos_val);
    prod_r[1] <= PROD_W'(x.q * sin_val);
    prod_r[2] <= PROD_W'(x.q * cos_val);
    prod_r[3] <= PROD_W'(x.i * sin_val);
    prod2_r   <= prod_r;
    // Truncation at 2^-5 LSB keeps the bias far below the output rounding
    rot_i_r   <= ROT_W'((SUM_W'(prod2_r[0]) + SUM_W'(prod2_r[1])) >>> ROT_SHIFT);
    rot_q_r   <= ROT_W'((SUM_W'(prod2_r[2]) - SUM_W'(prod2_r[3])) >>> ROT_SHIFT);
  end

  // HALF-BAND PAIRS
  // The sample at an odd Ts index waits for the even one after it.
  tag_t                                   last;
  logic        [N_STREAM-1:0][2*Y_W-1:0]  odd_hold_r;
  logic                                   step_r;
  logic        [  STREAM_W:0]             step_tag_r;
  logic                                   step_start_r;
  logic signed [       Y_W-1:0]           step_odd_i_r;
  logic signed [       Y_W-1:0]           step_odd_q_r;
  logic signed [       Y_W-1:0]           step_even_i_r;
  logic signed [       Y_W-1:0]           step_even_q_r;

  assign last = tag_r[LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_hold_r <= '0;
      step_r     <= 1'b0;
    end else if (i_clear) begin
      odd_hold_r <= '0;
      step_r     <= 1'b0;
    end else begin
      step_r <= last.valid && !last.odd;
      if (last.valid && last.odd) begin
        odd_hold_r[last.stream] <= {Y_W'(rot_q_r), Y_W'(rot_i_r)};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    step_tag_r    <= {last.upper, last.stream};
    step_start_r  <= last.start;
    step_odd_i_r  <= odd_hold_r[last.stream][Y_W-1:0];
    step_odd_q_r  <= odd_hold_r[last.stream][2*Y_W-1:Y_W];
    step_even_i_r <= Y_W'(rot_i_r);
    step_even_q_r <= Y_W'(rot_q_r);
  end

  assign o_step   = step_r;
  assign o_tag    = step_tag_r;
  assign o_start  = step_start_r;
  assign o_odd_i  = step_odd_i_r;
  assign o_odd_q  = step_odd_q_r;
  assign o_even_i = step_even_i_r;
  assign o_even_q = step_even_q_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic fits(logic signed [ROT_W-1:0] value);
    return value == ROT_W'(Y_W'(value));
  endfunction

  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last.valid |-> fits(rot_i_r) && fits(
      rot_q_r
  ))
  else $error("tba_prach_mix: mixed sample beyond %0d bits", Y_W);

  a_start_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_start) |-> !i_odd && !i_upper)
  else $error("tba_prach_mix: occasion start on a Ts index that is not a multiple of four");

  a_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("tba_prach_mix: samples in consecutive cycles");
`endif

endmodule
