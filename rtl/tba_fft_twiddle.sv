// Twiddle multiplier after each radix-2^2 pair of the IFFT.
module tba_fft_twiddle
  import tba_fft_pkg::*;
#(
    parameter int unsigned PAIR     = 0,
    parameter bit          SAT_JOBS = 1'b0  // carry the job tag of every saturation
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_sop_early,  // TW_LEAD cycles before sample 0
    input  fft_tag_t i_tag,
    input  cplx18_t  i_data,
    output logic     o_sop,
    output fft_tag_t o_tag,
    output cplx18_t  o_data,
    output logic     o_sat,
    output fft_tag_t o_sat_tag     // job of the saturated sample, zero without SAT_JOBS
);

  localparam int unsigned SPAN_LOG2 = FFT_STAGES - 2 * PAIR;  // block of the pair
  localparam int unsigned QUARTER_LOG2 = SPAN_LOG2 - 2;
  localparam int unsigned EXP_W = FFT_STAGES;
  localparam int unsigned ROM_W = TW_FRAC + 1;
  localparam int unsigned PROD_W = FFT_W + TW_W;
  localparam int unsigned ACC_W = PROD_W + 1;
  localparam int unsigned RND_W = ACC_W - TW_FRAC;
  localparam logic [FFT_POS_W-1:0] POS_LAST = '1;
  localparam logic [EXP_W-1:0] EXP_LIMIT = EXP_W'(3 << (FFT_STAGES - 2));
  localparam logic signed [FFT_W-1:0] SAT_MAX = {1'b0, {(FFT_W - 1) {1'b1}}};
  localparam logic signed [FFT_W-1:0] SAT_MIN = ~SAT_MAX;
  localparam logic [FFT_POS_W-1:0] POS_SOP = FFT_POS_W'(TW_LEAD + TW_LAT - 1);

  // LOOKAHEAD PHASE AND JOB
  logic     [FFT_POS_W-1:0] phase_r;
  logic     [FFT_POS_W-1:0] phase;
  logic                     run_r;
  logic                     in_job;
  logic                     armed_r;
  logic                     sop_r;
  fft_tag_t                 tag_r;

  assign phase  = i_sop_early ? '0 : phase_r;
  assign in_job = i_sop_early || run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      run_r   <= 1'b0;
      armed_r <= 1'b0;
      sop_r   <= 1'b0;
      tag_r   <= '0;
    end else begin
      phase_r <= phase + 1'b1;
      run_r   <= in_job && (phase != POS_LAST);
      sop_r   <= (i_sop_early || armed_r) && (phase == POS_SOP);
      if (i_sop_early) begin
        armed_r <= 1'b1;
        tag_r   <= i_tag;
      end else if (phase == POS_SOP) begin
        armed_r <= 1'b0;
      end
    end
  end

  // EXPONENT
  // Sample n3 of quarter (k1, k2) takes W^(n3 (k1 + 2 k2)) of the pair's span
  logic [QUARTER_LOG2-1:0] n3;
  logic                    k1;
  logic                    k2;
  logic [       EXP_W-1:0] exp_span;
  logic [       EXP_W-1:0] exp_r;

  assign n3 = phase[QUARTER_LOG2-1:0];
  assign k1 = phase[SPAN_LOG2-1];
  assign k2 = phase[SPAN_LOG2-2];
  assign exp_span = (k1 ? EXP_W'(n3) : '0) + (k2 ? EXP_W'({n3, 1'b0}) : '0);

  always_ff @(posedge i_clk) begin
    exp_r <= exp_span << (2 * PAIR);
  end

  // TABLE
  logic [ROM_W-1:0] rom_cos;
  logic [ROM_W-1:0] rom_sin;
  logic [ROM_W-1:0] cos_r;
  logic [ROM_W-1:0] sin_r;
  logic [      1:0] quadrant_r;

  tba_fft_twiddle_rom u_rom (
      .i_index(exp_r[8:0]),
      .o_cos  (rom_cos),
      .o_sin  (rom_sin)
  );

  always_ff @(posedge i_clk) begin
    cos_r      <= rom_cos;
    sin_r      <= rom_sin;
    quadrant_r <= exp_r[10:9];
  end

  // QUADRANT
  logic signed [TW_W-1:0] cos_s;
  logic signed [TW_W-1:0] sin_s;
  logic signed [TW_W-1:0] tw_re_r;
  logic signed [TW_W-1:0] tw_im_r;

  assign cos_s = $signed(TW_W'(cos_r));
  assign sin_s = $signed(TW_W'(sin_r));

  always_ff @(posedge i_clk) begin
    // Exponents stay below 1536, so the fourth quadrant never occurs
    case (quadrant_r)
      2'd0: begin
        tw_re_r <= cos_s;
        tw_im_r <= sin_s;
      end
      2'd1: begin
        tw_re_r <= -sin_s;
        tw_im_r <= cos_s;
      end
      default: begin
        tw_re_r <= -cos_s;
        tw_im_r <= -sin_s;
      end
    endcase
  end

  // DATA VALID
  logic [TW_LEAD+TW_LAT-2:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[TW_LEAD+TW_LAT-3:0], in_job};
    end
  end

  // MULTIPLY, TWO STAGES
  // Each 18 x 16 product is split on the twiddle byte boundary: two 18 x 8 partial
  // products in the first stage, their sum in the second.
  localparam int unsigned PART_W = FFT_W + 9;

  typedef struct packed {
    logic signed [PART_W-1:0] high;
    logic signed [PART_W-1:0] low;
  } partial_t;

  function automatic partial_t split_mul(input logic signed [FFT_W-1:0] data,
                                         input logic signed [TW_W-1:0] twiddle);
    partial_t part;
    part.high = data * FFT_W'($signed(twiddle[TW_W-1:8]));
    part.low  = data * FFT_W'($signed({1'b0, twiddle[7:0]}));
    return part;
  endfunction

  function automatic logic signed [PROD_W-1:0] join_mul(input partial_t part);
    return (PROD_W'(part.high) <<< 8) + PROD_W'(part.low);
  endfunction

  partial_t                 part_ii_r;
  partial_t                 part_qq_r;
  partial_t                 part_iq_r;
  partial_t                 part_qi_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_qq_r;
  logic signed [PROD_W-1:0] prod_iq_r;
  logic signed [PROD_W-1:0] prod_qi_r;

  always_ff @(posedge i_clk) begin
    part_ii_r <= split_mul(i_data.i, tw_re_r);
    part_qq_r <= split_mul(i_data.q, tw_im_r);
    part_iq_r <= split_mul(i_data.i, tw_im_r);
    part_qi_r <= split_mul(i_data.q, tw_re_r);
  end

  always_ff @(posedge i_clk) begin
    prod_ii_r <= join_mul(part_ii_r);
    prod_qq_r <= join_mul(part_qq_r);
    prod_iq_r <= join_mul(part_iq_r);
    prod_qi_r <= join_mul(part_qi_r);
  end

  // ADD
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;

  always_ff @(posedge i_clk) begin
    acc_re_r <= ACC_W'(prod_ii_r) - ACC_W'(prod_qq_r);
    acc_im_r <= ACC_W'(prod_iq_r) + ACC_W'(prod_qi_r);
  end

  // ROUND AND SATURATE
  function automatic logic signed [RND_W-1:0] round_even(input logic signed [ACC_W-1:0] value);
    logic signed [RND_W-1:0] whole;
    logic                    up;
    whole = $signed(value[ACC_W-1:TW_FRAC]);
    up = value[TW_FRAC-1] && ((|value[TW_FRAC-2:0]) || whole[0]);
    return whole + $signed(RND_W'(up));
  endfunction

  function automatic logic fits(input logic signed [RND_W-1:0] value);
    return value == RND_W'($signed(value[FFT_W-1:0]));
  endfunction

  function automatic logic signed [FFT_W-1:0] clip(input logic signed [RND_W-1:0] value);
    if (fits(value)) begin
      return $signed(value[FFT_W-1:0]);
    end
    return value[RND_W-1] ? SAT_MIN : SAT_MAX;
  endfunction

  logic signed [RND_W-1:0] rnd_re;
  logic signed [RND_W-1:0] rnd_im;
  cplx18_t                 out_r;
  logic                    sat_r;

  assign rnd_re = round_even(acc_re_r);
  assign rnd_im = round_even(acc_im_r);

  always_ff @(posedge i_clk) begin
    out_r.i <= clip(rnd_re);
    out_r.q <= clip(rnd_im);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= 1'b0;
    end else begin
      sat_r <= check_r[TW_LEAD+TW_LAT-2] && !(fits(rnd_re) && fits(rnd_im));
    end
  end

  assign o_sop  = sop_r;
  assign o_tag  = tag_r;
  assign o_data = out_r;
  assign o_sat  = sat_r;

  // JOB OF THE SATURATION
  // The tag register moves on at the next job's early start, while this job's last samples are
  // still in the multiplier, so the job of each sample travels with it.
  if (SAT_JOBS) begin : g_sat_job
    fft_tag_t [TW_LEAD+TW_LAT-2:0] check_tag_r;
    fft_tag_t                      sat_tag_r;

    always_ff @(posedge i_clk) begin
      check_tag_r <= {check_tag_r[TW_LEAD+TW_LAT-3:0], i_sop_early ? i_tag : tag_r};
      sat_tag_r   <= check_tag_r[TW_LEAD+TW_LAT-2];
    end

    assign o_sat_tag = sat_tag_r;
  end else begin : g_no_sat_job
    assign o_sat_tag = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PAIR < FFT_PAIRS)
    else $fatal(1, "tba_fft_twiddle: bad pair %0d", PAIR);
  end

  a_job_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sop_early |-> !run_r)
  else $error("tba_fft_twiddle: a job started before the previous one ended");

  a_exp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[0] |-> (exp_r < EXP_LIMIT))
  else $error("tba_fft_twiddle: exponent %0d out of range", exp_r);

  if (SAT_JOBS) begin : g_sat_job_check
    a_sat_tag_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sat_r |-> !$isunknown(o_sat_tag))
    else $error("tba_fft_twiddle: saturation without a job tag");
  end
`endif

endmodule
