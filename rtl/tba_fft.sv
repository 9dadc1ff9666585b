// 2048-point radix-2^2 single-path delay-feedback IFFT writing into the page pool.
module tba_fft
  import tba_pkg::*;
  import tba_fft_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_bin_valid,
    input  cplx16_t                i_bin,
    input  logic                   i_bin_sop,
    // Only the id, shifts and pages of the job record are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ifft_job_t              i_bin_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_pool_we,
    output logic      [PAGE_W-1:0] o_pool_page,
    output logic      [       7:0] o_pool_addr,
    output cplx16_t                o_pool_wdata,
    output logic                   o_job_done_valid,
    output job_id_t                o_job_done,
    output logic                   o_busy,
    output evt_t                   o_evt
);

  localparam int unsigned JOBS_W = $clog2(N_TAG + 1);

  // INPUT AND JOB TABLE
  // A job keeps its table entry until its last write, and jobs take entries in turn
  logic                                   start;
  logic                                   in_sop_r;
  fft_tag_t                               in_tag_r;
  fft_tag_t                               next_tag_r;
  cplx18_t                                in_data_r;
  logic       [N_TAG-1:0][FFT_STAGES-1:0] shift_tab_r;
  page_list_t [N_TAG-1:0]                 pages_tab_r;
  job_id_t    [N_TAG-1:0]                 id_tab_r;

  assign start = i_bin_valid && i_bin_sop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_sop_r   <= 1'b0;
      in_tag_r   <= '0;
      next_tag_r <= '0;
    end else begin
      in_sop_r <= start;
      if (start) begin
        in_tag_r   <= next_tag_r;
        next_tag_r <= next_tag_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      shift_tab_r[next_tag_r] <= i_bin_job.fft_shift;
      pages_tab_r[next_tag_r] <= i_bin_job.pages;
      id_tab_r[next_tag_r]    <= i_bin_job.id;
    end
  end

  // Idle cycles feed zeros so the last job drains
  always_ff @(posedge i_clk) begin
    if (i_bin_valid) begin
      in_data_r.i <= $signed({i_bin.i, FFT_GUARD'(0)});
      in_data_r.q <= $signed({i_bin.q, FFT_GUARD'(0)});
    end else begin
      in_data_r <= '0;
    end
  end

  // STAGES
  logic     [  FFT_STAGES:0] stage_sop;
  fft_tag_t [  FFT_STAGES:0] stage_tag;
  cplx18_t  [  FFT_STAGES:0] stage_data;
  logic     [FFT_STAGES-1:0] bf_sat;
  logic     [ FFT_PAIRS-1:0] tw_sat;
  logic                      wr_sat;

  assign stage_sop[0]  = in_sop_r;
  assign stage_tag[0]  = in_tag_r;
  assign stage_data[0] = in_data_r;

  for (genvar s = 0; s < FFT_STAGES; s++) begin : g_stage
    // A stage before a twiddle multiplier uses the early start, any other the exact one
    /* verilator lint_off UNUSEDSIGNAL */
    logic     bf_sop;
    logic     bf_sop_early;
    /* verilator lint_on UNUSEDSIGNAL */
    fft_tag_t bf_tag;
    cplx18_t  bf_data;
    logic     shift;

    assign shift = shift_tab_r[stage_tag[s]][s];

    tba_fft_bf #(
        .DELAY (1 << (FFT_STAGES - 1 - s)),
        .ROTATE(s % 2 == 1)
    ) u_bf (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_sop      (stage_sop[s]),
        .i_tag      (stage_tag[s]),
        .i_shift    (shift),
        .i_data     (stage_data[s]),
        .o_sop      (bf_sop),
        .o_sop_early(bf_sop_early),
        .o_tag      (bf_tag),
        .o_data     (bf_data),
        .o_sat      (bf_sat[s])
    );

    if (s % 2 == 1) begin : g_twiddle
      tba_fft_twiddle #(
          .PAIR(s / 2)
      ) u_twiddle (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_sop_early(bf_sop_early),
          .i_tag      (bf_tag),
          .i_data     (bf_data),
          .o_sop      (stage_sop[s+1]),
          .o_tag      (stage_tag[s+1]),
          .o_data     (stage_data[s+1]),
          .o_sat      (tw_sat[s/2])
      );
    end else begin : g_direct
      assign stage_sop[s+1]  = bf_sop;
      assign stage_tag[s+1]  = bf_tag;
      assign stage_data[s+1] = bf_data;
    end
  end

  // POOL WRITES
  tba_fft_writer u_writer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sop       (stage_sop[FFT_STAGES]),
      .i_pages     (pages_tab_r[stage_tag[FFT_STAGES]]),
      .i_id        (id_tab_r[stage_tag[FFT_STAGES]]),
      .i_data      (stage_data[FFT_STAGES]),
      .o_pool_we   (o_pool_we),
      .o_pool_page (o_pool_page),
      .o_pool_addr (o_pool_addr),
      .o_pool_wdata(o_pool_wdata),
      .o_done_valid(o_job_done_valid),
      .o_done      (o_job_done),
      .o_sat       (wr_sat)
  );

  // BUSY AND EVENTS
  logic [JOBS_W-1:0] jobs_r;
  logic              busy_r;
  evt_t              evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_r <= '0;
      busy_r <= 1'b0;
      evt_r  <= '0;
    end else begin
      jobs_r        <= jobs_r + JOBS_W'(start) - JOBS_W'(o_job_done_valid);
      busy_r        <= start || (jobs_r > JOBS_W'(o_job_done_valid));
      evt_r         <= '0;
      evt_r.sat_fft <= (|bf_sat) || (|tw_sat) || wr_sat;
    end
  end

  assign o_busy = busy_r;
  assign o_evt  = evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FFT_POS_W:0] in_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r <= '0;
    end else if (start) begin
      in_count_r <= (FFT_POS_W + 1)'((1 << FFT_POS_W) - 1);
    end else if (in_count_r != '0) begin
      in_count_r <= in_count_r - 1'b1;
    end
  end

  a_bins_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_count_r != '0) |-> i_bin_valid)
  else $error("tba_fft: gap inside a job");

  a_sop_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bin_sop && i_bin_valid |-> in_count_r == '0)
  else $error("tba_fft: start of job inside a job");

  a_valid_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bin_valid |-> i_bin_sop || in_count_r != '0)
  else $error("tba_fft: bin outside a job");

  a_jobs_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> jobs_r < JOBS_W'(N_TAG))
  else $error("tba_fft: more than %0d jobs in flight", N_TAG);

  a_done_with_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_done_valid |-> jobs_r != '0)
  else $error("tba_fft: job done with no job in flight");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> ##(FFT_LAT - WR_LAT) stage_sop[FFT_STAGES])
  else $error("tba_fft: job start not at the writer %0d cycles after bin 0", FFT_LAT - WR_LAT);

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pool_we |-> o_busy)
  else $error("tba_fft: pool write while not busy");
`endif

endmodule
