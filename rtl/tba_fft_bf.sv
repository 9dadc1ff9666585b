// One radix-2 butterfly stage of the single-path delay-feedback IFFT.
module tba_fft_bf
  import tba_fft_pkg::*;
#(
    parameter int unsigned DELAY    = 1024,
    parameter bit          ROTATE   = 1'b0,  // second stage of a radix-2^2 pair
    parameter bit          SAT_JOBS = 1'b0   // carry the job tag of every saturation
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_sop,
    input  fft_tag_t i_tag,
    input  logic     i_shift,
    input  cplx18_t  i_data,
    output logic     o_sop,
    output logic     o_sop_early,
    output fft_tag_t o_tag,
    output cplx18_t  o_data,
    output logic     o_sat,
    output fft_tag_t o_sat_tag     // job of the saturated sample, zero without SAT_JOBS
);

  localparam int unsigned DELAY_LOG2 = $clog2(DELAY);
  localparam int unsigned LAT = DELAY + BF_LAT_EXTRA;
  localparam int unsigned SUM_W = FFT_W + 1;
  localparam bit FEEDBACK = (DELAY >= 8);
  localparam logic [FFT_POS_W-1:0] POS_LAST = '1;
  localparam logic [FFT_POS_W-1:0] POS_SOP = FFT_POS_W'(LAT - 1);
  localparam logic [FFT_POS_W-1:0] POS_EARLY = (LAT > TW_LEAD) ? FFT_POS_W'(LAT - 1 - TW_LEAD) : '0;
  localparam int unsigned ROT_BIT = ROTATE ? DELAY_LOG2 + 1 : DELAY_LOG2;

  localparam logic signed [FFT_W-1:0] SAT_MAX = {1'b0, {(FFT_W - 1) {1'b1}}};
  localparam logic signed [FFT_W-1:0] SAT_MIN = ~SAT_MAX;

  typedef struct packed {
    logic signed [SUM_W-1:0] q;
    logic signed [SUM_W-1:0] i;
  } cplx19_t;

  // Sum or difference of two 18-bit values back to 18 bits
  function automatic logic signed [FFT_W-1:0] narrow(input logic signed [SUM_W-1:0] value,
                                                     input logic halve);
    logic signed [FFT_W-1:0] half;
    half = $signed(value[SUM_W-1:1]);
    if (halve) begin
      // round half to even, cannot overflow
      return half + $signed(FFT_W'(value[0] & value[1]));
    end else if (value[SUM_W-1] != value[SUM_W-2]) begin
      return value[SUM_W-1] ? SAT_MIN : SAT_MAX;
    end else begin
      return $signed(value[FFT_W-1:0]);
    end
  endfunction

  function automatic logic overflows(input logic signed [SUM_W-1:0] value);
    return value[SUM_W-1] != value[SUM_W-2];
  endfunction

  function automatic cplx19_t widen(input cplx18_t value);
    cplx19_t wide;
    wide.i = SUM_W'(value.i);
    wide.q = SUM_W'(value.q);
    return wide;
  endfunction

  // PHASE AND JOB
  logic     [FFT_POS_W-1:0] phase_r;
  logic     [FFT_POS_W-1:0] phase;
  logic                     run_r;
  logic                     in_job;
  logic                     armed_r;
  logic                     shift_r;
  logic                     shift_now;
  fft_tag_t                 tag_r;
  logic                     sop_r;
  logic                     sop_early_r;
  logic                     bf;
  logic                     rot;

  assign phase     = i_sop ? '0 : phase_r;
  assign in_job    = i_sop || run_r;
  assign shift_now = i_sop ? i_shift : shift_r;
  assign bf        = phase[DELAY_LOG2];
  assign rot       = ROTATE && phase[ROT_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= '0;
      run_r       <= 1'b0;
      armed_r     <= 1'b0;
      shift_r     <= 1'b0;
      tag_r       <= '0;
      sop_r       <= 1'b0;
      sop_early_r <= 1'b0;
    end else begin
      phase_r     <= phase + 1'b1;
      run_r       <= in_job && (phase != POS_LAST);
      sop_r       <= (i_sop || armed_r) && (phase == POS_SOP);
      sop_early_r <= (i_sop || armed_r) && (phase == POS_EARLY);
      if (i_sop) begin
        armed_r <= 1'b1;
        shift_r <= i_shift;
        tag_r   <= i_tag;
      end else if (phase == POS_SOP) begin
        armed_r <= 1'b0;
      end
    end
  end

  // BUTTERFLY OPERANDS
  cplx18_t a_in;  // sample from DELAY cycles earlier
  cplx19_t sum_now;
  cplx19_t diff_now;

  always_comb begin
    if (rot) begin
      // a + jb and a - jb
      sum_now.i  = SUM_W'(a_in.i) - SUM_W'(i_data.q);
      sum_now.q  = SUM_W'(a_in.q) + SUM_W'(i_data.i);
      diff_now.i = SUM_W'(a_in.i) + SUM_W'(i_data.q);
      diff_now.q = SUM_W'(a_in.q) - SUM_W'(i_data.i);
    end else begin
      sum_now.i  = SUM_W'(a_in.i) + SUM_W'(i_data.i);
      sum_now.q  = SUM_W'(a_in.q) + SUM_W'(i_data.q);
      diff_now.i = SUM_W'(a_in.i) - SUM_W'(i_data.i);
      diff_now.q = SUM_W'(a_in.q) - SUM_W'(i_data.q);
    end
  end

  // ADD STAGE
  cplx19_t add_top_r;
  logic    add_halve_r;
  logic    add_check_r;
  cplx18_t round_top_r;
  logic    sat_bot;
  logic    sat_r;

  if (FEEDBACK) begin : g_feedback

    cplx19_t add_bot_r;
    cplx18_t round_bot_r;
    logic    line_en_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        line_en_r <= 1'b0;
      end else begin
        line_en_r <= 1'b1;
      end
    end

    // The add and round registers sit inside the loop, so the line is three short.
    tba_delay_line #(
        .WIDTH($bits(cplx18_t)),
        .DEPTH(DELAY - 1 - BF_LAT_EXTRA)
    ) u_delay (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (line_en_r),
        .i_data (round_bot_r),
        .o_data (a_in)
    );

    always_ff @(posedge i_clk) begin
      add_top_r   <= bf ? sum_now : widen(a_in);
      add_bot_r   <= bf ? diff_now : widen(i_data);
      add_halve_r <= bf && shift_now;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        add_check_r <= 1'b0;
      end else begin
        add_check_r <= bf && in_job;
      end
    end

    always_ff @(posedge i_clk) begin
      round_bot_r.i <= narrow(add_bot_r.i, add_halve_r);
      round_bot_r.q <= narrow(add_bot_r.q, add_halve_r);
    end

    assign sat_bot = !add_halve_r && (overflows(add_bot_r.i) || overflows(add_bot_r.q));

    // Job of the saturation
    if (SAT_JOBS) begin : g_sat_job
      fft_tag_t sat_tag_r;

      // The tag register loads with sample 0, so it always names the job in the add stage
      always_ff @(posedge i_clk) begin
        sat_tag_r <= tag_r;
      end

      assign o_sat_tag = sat_tag_r;
    end else begin : g_no_sat_job
      assign o_sat_tag = '0;
    end

  end else begin : g_feedforward

    // Short stages keep the input and the differences in flops instead of a loop
    typedef struct packed {
      logic    halve;
      cplx19_t value;
    } diff_entry_t;

    cplx18_t     [DELAY-1:0] in_r;
    diff_entry_t [DELAY-1:0] diff_r;
    logic        [DELAY-1:0] check_r;
    diff_entry_t             diff_new;

    assign a_in = in_r[DELAY-1];
    assign diff_new.halve = shift_now;
    assign diff_new.value = diff_now;

    always_ff @(posedge i_clk) begin
      in_r[0]   <= i_data;
      diff_r[0] <= diff_new;
      for (int unsigned k = 1; k < DELAY; k++) begin
        in_r[k]   <= in_r[k-1];
        diff_r[k] <= diff_r[k-1];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        check_r <= '0;
      end else begin
        check_r[0] <= bf && in_job;
        for (int unsigned k = 1; k < DELAY; k++) begin
          check_r[k] <= check_r[k-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      add_top_r   <= bf ? sum_now : diff_r[DELAY-1].value;
      add_halve_r <= bf ? shift_now : diff_r[DELAY-1].halve;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        add_check_r <= 1'b0;
      end else begin
        add_check_r <= bf ? in_job : check_r[DELAY-1];
      end
    end

    assign sat_bot = 1'b0;

    // Job of the saturation
    // A difference leaves after the next job has started, so its tag runs beside it
    if (SAT_JOBS) begin : g_sat_job
      fft_tag_t             tag_now;
      fft_tag_t [DELAY-1:0] diff_tag_r;
      fft_tag_t             add_tag_r;
      fft_tag_t             sat_tag_r;

      assign tag_now = i_sop ? i_tag : tag_r;

      always_ff @(posedge i_clk) begin
        diff_tag_r[0] <= tag_now;
        for (int unsigned k = 1; k < DELAY; k++) begin
          diff_tag_r[k] <= diff_tag_r[k-1];
        end
      end

      always_ff @(posedge i_clk) begin
        add_tag_r <= bf ? tag_now : diff_tag_r[DELAY-1];
        sat_tag_r <= add_tag_r;
      end

      assign o_sat_tag = sat_tag_r;
    end else begin : g_no_sat_job
      assign o_sat_tag = '0;
    end

  end

  // ROUND STAGE
  logic sat_top;

  assign sat_top = !add_halve_r && (overflows(add_top_r.i) || overflows(add_top_r.q));

  always_ff @(posedge i_clk) begin
    round_top_r.i <= narrow(add_top_r.i, add_halve_r);
    round_top_r.q <= narrow(add_top_r.q, add_halve_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= 1'b0;
    end else begin
      sat_r <= add_check_r && (sat_top || sat_bot);
    end
  end

  assign o_sop       = sop_r;
  assign o_sop_early = sop_early_r;
  assign o_tag       = tag_r;
  assign o_data      = round_top_r;
  assign o_sat       = sat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DELAY >= 1 && DELAY <= 1024 && (1 << DELAY_LOG2) == DELAY)
    else $fatal(1, "tba_fft_bf: bad delay %0d", DELAY);
    assert (!ROTATE || LAT > TW_LEAD)
    else $fatal(1, "tba_fft_bf: latency %0d too short for the twiddle lead", LAT);
  end

  a_job_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sop |-> !run_r)
  else $error("tba_fft_bf: a job started before the previous one ended");

  a_sop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sop_r |-> !armed_r)
  else $error("tba_fft_bf: output start without a pending job");

  if (SAT_JOBS) begin : g_sat_job_check
    a_sat_tag_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sat_r |-> !$isunknown(o_sat_tag))
    else $error("tba_fft_bf: saturation without a job tag");
  end
`endif

endmodule
