// Half-subcarrier rotation of the receive FFT input, conjugated for the IFFT.
module tba_rxfft_rot
  import tba_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic    [     31:0] i_phase,  // POOL_RD_LAT cycles ahead of its sample
    input  logic                i_valid,
    input  logic    [TAG_W-1:0] i_tag,
    input  cplx16_t             i_data,
    output logic                o_valid,
    output logic    [TAG_W-1:0] o_tag,
    output cplx16_t             o_data,   // conj(x exp(-j phase)), ROT_LAT cycles after i_data
    output logic                o_sat
);

  localparam int unsigned NCO_LAT = 7;
  localparam int unsigned ALIGN = NCO_LAT - POOL_RD_LAT;
  localparam int unsigned ROT_LAT = ALIGN + 4;
  localparam int unsigned TRIG_W = 18;  // s1.16
  localparam int unsigned PROD_W = 16 + TRIG_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned FRAC_DROP = 16;  // 2^-29 to 2^-13
  localparam int unsigned RND_W = SUM_W - FRAC_DROP + 1;
  localparam logic signed [RND_W-1:0] MAX_POS = RND_W'(32767);
  localparam logic signed [RND_W-1:0] MIN_I = -RND_W'(32768);
  localparam logic signed [RND_W-1:0] MIN_Q = -RND_W'(32767);
  localparam logic [15:0] OUT_MAX = 16'h7FFF;
  localparam logic [15:0] OUT_MIN_I = 16'h8000;
  localparam logic [15:0] OUT_MIN_Q = 16'h8001;

  // SINE AND COSINE
  logic signed [TRIG_W-1:0] cos_val;
  logic signed [TRIG_W-1:0] sin_val;

  tba_mix_nco u_nco (
      .i_clk  (i_clk),
      .i_phase(i_phase),
      .o_cos  (cos_val),
      .o_sin  (sin_val)
  );

  // SAMPLE AND TAG ALIGNMENT
  cplx16_t [ALIGN-1:0] data_r;
  logic    [ROT_LAT-1:0] valid_r;
  logic    [ROT_LAT-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    data_r[0] <= i_data;
    for (int s = 1; s < ALIGN; s++) begin
      data_r[s] <= data_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      tag_r   <= '0;
    end else begin
      valid_r <= {valid_r[ROT_LAT-2:0], i_valid};
      tag_r   <= {tag_r[ROT_LAT-2:0], i_tag};
    end
  end

  // MULTIPLY, TWO STAGES
  cplx16_t                  x;
  logic signed [PROD_W-1:0] prod_ic;
  logic signed [PROD_W-1:0] prod_qs;
  logic signed [PROD_W-1:0] prod_is;
  logic signed [PROD_W-1:0] prod_qc;

  assign x = data_r[ALIGN-1];

  tba_cpw_mul #(
      .A_W(16),
      .B_W(TRIG_W)
  ) u_mul_ic (
      .i_clk (i_clk),
      .i_a   (x.i),
      .i_b   (cos_val),
      .o_prod(prod_ic)
  );

  tba_cpw_mul #(
      .A_W(16),
      .B_W(TRIG_W)
  ) u_mul_qs (
      .i_clk (i_clk),
      .i_a   (x.q),
      .i_b   (sin_val),
      .o_prod(prod_qs)
  );

  tba_cpw_mul #(
      .A_W(16),
      .B_W(TRIG_W)
  ) u_mul_is (
      .i_clk (i_clk),
      .i_a   (x.i),
      .i_b   (sin_val),
      .o_prod(prod_is)
  );

  tba_cpw_mul #(
      .A_W(16),
      .B_W(TRIG_W)
  ) u_mul_qc (
      .i_clk (i_clk),
      .i_a   (x.q),
      .i_b   (cos_val),
      .o_prod(prod_qc)
  );

  // ADD
  // Real part of x exp(-j phase), and the negated imaginary part, so the sum is already conjugated
  logic signed [SUM_W-1:0] sum_i_r;
  logic signed [SUM_W-1:0] sum_q_r;

  always_ff @(posedge i_clk) begin
    sum_i_r <= SUM_W'(prod_ic) + SUM_W'(prod_qs);
    sum_q_r <= SUM_W'(prod_is) - SUM_W'(prod_qc);
  end

  // ROUND AND SATURATE
  // Q stays within +-32767 so that the conjugate of the rotated sample fits 16 bits.
  function automatic logic signed [RND_W-1:0] round_even(input logic signed [SUM_W-1:0] value);
    logic signed [RND_W-1:0] whole;
    logic                    up;
    whole = RND_W'($signed(value[SUM_W-1:FRAC_DROP]));
    up = value[FRAC_DROP-1] && ((|value[FRAC_DROP-2:0]) || whole[0]);
    return whole + $signed(RND_W'(up));
  endfunction

  logic signed [RND_W-1:0] rnd_i;
  logic signed [RND_W-1:0] rnd_q;
  logic                    over_i;
  logic                    over_q;
  cplx16_t                 out_r;
  logic                    sat_r;

  assign rnd_i  = round_even(sum_i_r);
  assign rnd_q  = round_even(sum_q_r);
  assign over_i = (rnd_i > MAX_POS) || (rnd_i < MIN_I);
  assign over_q = (rnd_q > MAX_POS) || (rnd_q < MIN_Q);

  always_ff @(posedge i_clk) begin
    out_r.i <= (rnd_i > MAX_POS) ? OUT_MAX : (rnd_i < MIN_I) ? OUT_MIN_I : rnd_i[15:0];
    out_r.q <= (rnd_q > MAX_POS) ? OUT_MAX : (rnd_q < MIN_Q) ? OUT_MIN_Q : rnd_q[15:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= 1'b0;
    end else begin
      sat_r <= valid_r[ROT_LAT-2] && (over_i || over_q);
    end
  end

  assign o_valid = valid_r[ROT_LAT-1];
  assign o_tag   = tag_r[ROT_LAT-1];
  assign o_data  = out_r;
  assign o_sat   = sat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NCO_LAT > POOL_RD_LAT)
    else $fatal(1, "tba_rxfft_rot: the pool latency %0d leaves no room for the NCO", POOL_RD_LAT);
  end

  a_sat_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat |-> o_valid)
  else $error("tba_rxfft_rot: saturation outside a sample");
`endif

endmodule
