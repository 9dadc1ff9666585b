// Odd phase of a half-band x2 interpolator, time-shared by interleaved streams.
module tba_duc_hb #(
    parameter int unsigned                         DATA_W = 16,  // I and Q of a sample
    parameter int unsigned                         SIDE_W = 2,   // bits carried with a sample
    parameter int unsigned                         DEPTH  = 8,   // interleaved streams
    parameter int unsigned                         PAIRS  = 6,
    parameter int unsigned                         COEF_W = 18,
    parameter logic        [PAIRS-1:0][COEF_W-1:0] COEF   = '0,  // index 0 is the innermost pair
    parameter int unsigned                         SUM_W  = 36,
    parameter int unsigned                         SHIFT  = 14   // the sum is rounded at this bit
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_clear,
    input  logic                              i_shift,
    input  logic        [SIDE_W+2*DATA_W-1:0] i_sample,  // {side, q, i}
    output logic        [SIDE_W+2*DATA_W-1:0] o_centre,
    output logic signed [          SUM_W-1:0] o_sum_i,
    output logic signed [          SUM_W-1:0] o_sum_q
);

  localparam int unsigned SAMPLE_W = SIDE_W + 2 * DATA_W;
  localparam int unsigned HIST = 2 * PAIRS - 1;  // past samples per stream
  localparam int unsigned CHAIN = DEPTH * HIST;
  localparam int unsigned PRE_W = DATA_W + 1;
  localparam int unsigned PROD_W = PRE_W + COEF_W;
  localparam int unsigned LEVELS = $clog2(PAIRS);  // the last level is not registered

  // Terms left after each adder level
  function automatic int unsigned terms(int unsigned level);
    int unsigned count = PAIRS;
    for (int l = 0; l < level; l++) count = (count + 1) / 2;
    return count;
  endfunction

  // The rounding constant joins the unpaired term of the first odd level
  function automatic int unsigned half_level();
    for (int l = 0; l < LEVELS; l++) if (terms(l) % 2 == 1) return l;
    return 0;
  endfunction

  localparam int unsigned HALF_LEVEL = half_level();
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (SHIFT - 1);

  // HISTORY
  // One shift per sample. Streams arrive in strict rotation, so the current
  // stream's sample from m samples back sits at chain[DEPTH m - 1].
  logic [CHAIN-1:0][SAMPLE_W-1:0] chain_r;
  logic [   HIST:0][SAMPLE_W-1:0] taps;  // taps[m] = x[q - m]
  logic signed [DATA_W-1:0] tap_i[HIST+1];
  logic signed [DATA_W-1:0] tap_q[HIST+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else if (i_clear) begin
      chain_r <= '0;
    end else if (i_shift) begin
      chain_r <= {chain_r[CHAIN-2:0], i_sample};
    end
  end

  always_comb begin
    taps[0] = i_sample;
    for (int m = 1; m <= HIST; m++) begin
      taps[m] = chain_r[DEPTH*m-1];
    end
    for (int m = 0; m <= HIST; m++) begin
      tap_i[m] = taps[m][DATA_W-1:0];
      tap_q[m] = taps[m][2*DATA_W-1:DATA_W];
    end
  end

  assign o_centre = taps[PAIRS];

  // PRE-ADDERS
  // Pair p adds the samples p places either side of the centre.
  logic signed [PRE_W-1:0] pre_i_r[PAIRS];
  logic signed [PRE_W-1:0] pre_q_r[PAIRS];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      pre_i_r[p] <= PRE_W'(tap_i[PAIRS-1-p]) + PRE_W'(tap_i[PAIRS+p]);
      pre_q_r[p] <= PRE_W'(tap_q[PAIRS-1-p]) + PRE_W'(tap_q[PAIRS+p]);
    end
  end

  // MULTIPLIERS
  logic signed [SUM_W-1:0] prod_i[PAIRS];
  logic signed [SUM_W-1:0] prod_q[PAIRS];

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    logic signed [PROD_W-1:0] mul_i;
    logic signed [PROD_W-1:0] mul_q;

    tba_duc_mul #(
        .DATA_W(PRE_W),
        .COEF_W(COEF_W),
        .COEF  (COEF[p])
    ) u_mul_i (
        .i_clk (i_clk),
        .i_data(pre_i_r[p]),
        .o_prod(mul_i)
    );

    tba_duc_mul #(
        .DATA_W(PRE_W),
        .COEF_W(COEF_W),
        .COEF  (COEF[p])
    ) u_mul_q (
        .i_clk (i_clk),
        .i_data(pre_q_r[p]),
        .o_prod(mul_q)
    );

    assign prod_i[p] = SUM_W'(mul_i);
    assign prod_q[p] = SUM_W'(mul_q);
  end

  // ADDER TREE
  // One level per stage, pairs in order. The final addition is left to the
  // caller's output register. Every level has its own term arrays, so no
  // signal spans two levels.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic signed [SUM_W-1:0] term_i[terms(l)];
    logic signed [SUM_W-1:0] term_q[terms(l)];

    if (l == 0) begin : g_products
      assign term_i = prod_i;
      assign term_q = prod_q;
    end else begin : g_sums
      for (genvar t = 0; t < terms(l); t++) begin : g_term
        logic signed [SUM_W-1:0] next_i;
        logic signed [SUM_W-1:0] next_q;

        if (2 * t + 1 < terms(l - 1)) begin : g_add
          assign next_i = g_level[l-1].term_i[2*t] + g_level[l-1].term_i[2*t+1];
          assign next_q = g_level[l-1].term_q[2*t] + g_level[l-1].term_q[2*t+1];
        end else if (l - 1 == HALF_LEVEL) begin : g_round
          assign next_i = g_level[l-1].term_i[2*t] + HALF;
          assign next_q = g_level[l-1].term_q[2*t] + HALF;
        end else begin : g_pass
          assign next_i = g_level[l-1].term_i[2*t];
          assign next_q = g_level[l-1].term_q[2*t];
        end

        if (l == LEVELS) begin : g_out
          assign term_i[t] = next_i;
          assign term_q[t] = next_q;
        end else begin : g_reg
          logic signed [SUM_W-1:0] level_i_r;
          logic signed [SUM_W-1:0] level_q_r;

          always_ff @(posedge i_clk) begin
            level_i_r <= next_i;
            level_q_r <= next_q;
          end

          assign term_i[t] = level_i_r;
          assign term_q[t] = level_q_r;
        end
      end
    end
  end

  assign o_sum_i = g_level[LEVELS].term_i[0];
  assign o_sum_q = g_level[LEVELS].term_q[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PAIRS >= 2 && terms(LEVELS) == 1)
    else $fatal(1, "tba_duc_hb: %0d pairs do not reduce to one sum", PAIRS);
    assert (terms(HALF_LEVEL) % 2 == 1)
    else $fatal(1, "tba_duc_hb: no unpaired term for the rounding constant with %0d pairs", PAIRS);
  end
`endif

endmodule
