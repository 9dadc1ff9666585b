// Half-band decimator by two on the shared half-band kernel, time-shared by interleaved streams.
module tba_ddc_hb #(
    parameter int unsigned DATA_W = 22,  // I and Q in and out
    parameter int unsigned OUT_W = 22,
    parameter int unsigned FLAG_W = 2,  // bits carried with the even sample
    parameter int unsigned TAG_W = 4,  // bits carried with the step
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PAIRS = 3,
    parameter int unsigned COEF_W = 18,
    parameter logic [PAIRS-1:0][COEF_W-1:0] COEF = '0,  // index 0 is the innermost pair
    parameter int unsigned SUM_W = 42
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_step,
    input  logic                     i_live,
    input  logic        [ TAG_W-1:0] i_tag,
    input  logic        [FLAG_W-1:0] i_flags,
    input  logic signed [DATA_W-1:0] i_odd_i,   // sample 2m - 1
    input  logic signed [DATA_W-1:0] i_odd_q,
    input  logic signed [DATA_W-1:0] i_even_i,  // sample 2m
    input  logic signed [DATA_W-1:0] i_even_q,
    output logic                     o_live,
    output logic        [ TAG_W-1:0] o_tag,
    output logic        [FLAG_W-1:0] o_flags,
    output logic signed [ OUT_W-1:0] o_i,
    output logic signed [ OUT_W-1:0] o_q
);

  // Taps are integers over 2^18 with the centre tap 2^17
  localparam int unsigned SHIFT = 18;
  localparam int unsigned CENTRE_SHIFT = 17;
  localparam int unsigned SIDE_W = FLAG_W + 2 * DATA_W;
  localparam int unsigned LEVELS = $clog2(PAIRS);
  localparam int unsigned SUM_LAT = LEVELS + 3;  // step to the registered sum

  // KERNEL
  // The odd sample enters the history with the even sample that follows it
  // as side bits. When the newest odd sample is 2m + 2 PAIRS - 1, the output
  // sample 2m is centred and its even sample sits PAIRS steps back, which is
  // the kernel's centre tap.
  typedef struct packed {
    logic [FLAG_W-1:0]        flags;
    logic signed [DATA_W-1:0] even_q;
    logic signed [DATA_W-1:0] even_i;
    logic signed [DATA_W-1:0] odd_q;
    logic signed [DATA_W-1:0] odd_i;
  } sample_t;

  sample_t                 newest;
  /* verilator lint_off UNUSEDSIGNAL */
  sample_t                 centre;  // its odd half belongs to the pairs
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;

  // A step that is not live enters as zero
  always_comb begin
    newest = '0;
    if (i_live) begin
      newest = '{
          flags: i_flags,
          even_q: i_even_q,
          even_i: i_even_i,
          odd_q: i_odd_q,
          odd_i: i_odd_i
      };
    end
  end

  tba_duc_hb #(
      .DATA_W(DATA_W),
      .SIDE_W(SIDE_W),
      .DEPTH (DEPTH),
      .PAIRS (PAIRS),
      .COEF_W(COEF_W),
      .COEF  (COEF),
      .SUM_W (SUM_W),
      .SHIFT (SHIFT)
  ) u_kernel (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_shift (i_step),
      .i_sample(newest),
      .o_centre(centre),
      .o_sum_i (sum_i),
      .o_sum_q (sum_q)
  );

  // TAGS AND CENTRE TAP
  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic [FLAG_W-1:0]        flags;
    logic signed [DATA_W-1:0] even_q;
    logic signed [DATA_W-1:0] even_i;
  } tap_t;

  tap_t [SUM_LAT-1:0] tap_r;
  logic [SUM_LAT-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[SUM_LAT-2:0] & {(SUM_LAT - 1) {!i_clear}}, i_step && i_live && !i_clear};
    end
  end

  always_ff @(posedge i_clk) begin
    tap_r <= {tap_r[SUM_LAT-2:0], i_tag, centre.flags, centre.even_q, centre.even_i};
  end

  // CENTRE TAP AND ROUNDING
  // The kernel's sum already holds the half-LSB constant, and the centre
  // term has no bits below CENTRE_SHIFT, so one addition rounds the output.
  logic signed [ SUM_W-1:0] sum_i_r;
  logic signed [ SUM_W-1:0] sum_q_r;
  logic signed [ SUM_W-1:0] total_i;
  logic signed [ SUM_W-1:0] total_q;
  tap_t                     last;
  logic                     out_live_r;
  logic        [ TAG_W-1:0] out_tag_r;
  logic        [FLAG_W-1:0] out_flags_r;
  logic signed [ OUT_W-1:0] out_i_r;
  logic signed [ OUT_W-1:0] out_q_r;

  always_ff @(posedge i_clk) begin
    sum_i_r <= sum_i;
    sum_q_r <= sum_q;
  end

  assign last    = tap_r[SUM_LAT-1];
  assign total_i = sum_i_r + (SUM_W'(last.even_i) <<< CENTRE_SHIFT);
  assign total_q = sum_q_r + (SUM_W'(last.even_q) <<< CENTRE_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_live_r <= 1'b0;
    end else begin
      out_live_r <= live_r[SUM_LAT-1] && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    out_tag_r <= last.tag;
    out_flags_r <= last.flags;
    out_i_r <= OUT_W'(total_i >>> SHIFT);
    out_q_r <= OUT_W'(total_q >>> SHIFT);
  end

  assign o_live  = out_live_r;
  assign o_tag   = out_tag_r;
  assign o_flags = out_flags_r;
  assign o_i     = out_i_r;
  assign o_q     = out_q_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The bits from the output's sign bit up are all equal when the sum fits
  function automatic logic fits(logic [SUM_W-SHIFT-OUT_W:0] upper);
    return (upper == '0) || (upper == '1);
  endfunction

  initial begin
    assert (SUM_LAT >= 2)
    else $fatal(1, "tba_ddc_hb: %0d pairs leave no tag pipeline", PAIRS);
  end

  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[SUM_LAT-1] |-> fits(
      total_i[SUM_W-1:SHIFT+OUT_W-1]
  ) && fits(
      total_q[SUM_W-1:SHIFT+OUT_W-1]
  ))
  else
    $error(
        "tba_ddc_hb: output %0d %0d beyond %0d bits", total_i >>> SHIFT, total_q >>> SHIFT, OUT_W
    );
`endif

endmodule
