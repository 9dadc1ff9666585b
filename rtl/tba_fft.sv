// 2048-point radix-2^2 single-path delay-feedback IFFT writing into the page pool.
module tba_fft
  import tba_pkg::*;
  import tba_fft_pkg::*;
#(
    parameter bit SAT_JOBS = 1'b0  // build the saturation job lanes
) (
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
    output evt_t                   o_evt,
    output logic      [ N_TAG-1:0] o_sat_job_valid,   // one lane per job table entry
    output job_id_t   [ N_TAG-1:0] o_sat_job          // lanes are zero without SAT_JOBS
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
  // Tied to zero and unread without SAT_JOBS
  /* verilator lint_off UNUSEDSIGNAL */
  fft_tag_t [FFT_STAGES-1:0] bf_sat_tag;
  fft_tag_t [ FFT_PAIRS-1:0] tw_sat_tag;
  fft_tag_t                  wr_sat_tag;
  /* verilator lint_on UNUSEDSIGNAL */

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
        .DELAY   (1 << (FFT_STAGES - 1 - s)),
        .ROTATE  (s % 2 == 1),
        .SAT_JOBS(SAT_JOBS)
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
        .o_sat      (bf_sat[s]),
        .o_sat_tag  (bf_sat_tag[s])
    );

    if (s % 2 == 1) begin : g_twiddle
      tba_fft_twiddle #(
          .PAIR    (s / 2),
          .SAT_JOBS(SAT_JOBS)
      ) u_twiddle (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_sop_early(bf_sop_early),
          .i_tag      (bf_tag),
          .i_data     (bf_data),
          .o_sop      (stage_sop[s+1]),
          .o_tag      (stage_tag[s+1]),
          .o_data     (stage_data[s+1]),
          .o_sat      (tw_sat[s/2]),
          .o_sat_tag  (tw_sat_tag[s/2])
      );
    end else begin : g_direct
      assign stage_sop[s+1]  = bf_sop;
      assign stage_tag[s+1]  = bf_tag;
      assign stage_data[s+1] = bf_data;
    end
  end

  // POOL WRITES
  tba_fft_writer #(
      .SAT_JOBS(SAT_JOBS)
  ) u_writer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sop       (stage_sop[FFT_STAGES]),
      .i_tag       (stage_tag[FFT_STAGES]),
      .i_pages     (pages_tab_r[stage_tag[FFT_STAGES]]),
      .i_id        (id_tab_r[stage_tag[FFT_STAGES]]),
      .i_data      (stage_data[FFT_STAGES]),
      .o_pool_we   (o_pool_we),
      .o_pool_page (o_pool_page),
      .o_pool_addr (o_pool_addr),
      .o_pool_wdata(o_pool_wdata),
      .o_done_valid(o_job_done_valid),
      .o_done      (o_job_done),
      .o_sat       (wr_sat),
      .o_sat_tag   (wr_sat_tag)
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

  // SATURATION PER JOB
  // A lane is valid in the cycle of o_evt.sat_fft and names the job of each entry whose sample
  // saturated. Several jobs can saturate in one cycle at different stages.
  if (SAT_JOBS) begin : g_sat_job
    logic [N_TAG-1:0] sat_hit;
    logic [N_TAG-1:0] sat_job_valid_r;

    always_comb begin
      sat_hit = '0;
      for (int t = 0; t < N_TAG; t++) begin
        for (int s = 0; s < FFT_STAGES; s++) begin
          sat_hit[t] |= bf_sat[s] && (bf_sat_tag[s] == TAG_W'(t));
        end
        for (int p = 0; p < FFT_PAIRS; p++) begin
          sat_hit[t] |= tw_sat[p] && (tw_sat_tag[p] == TAG_W'(t));
        end
        sat_hit[t] |= wr_sat && (wr_sat_tag == TAG_W'(t));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sat_job_valid_r <= '0;
      end else begin
        sat_job_valid_r <= sat_hit;
      end
    end

    // An entry is rewritten only after its job is done, which is never before its last event
    assign o_sat_job_valid = sat_job_valid_r;
    assign o_sat_job       = id_tab_r;
  end else begin : g_no_sat_job
    assign o_sat_job_valid = '0;
    assign o_sat_job       = '0;
  end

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

  // Entries holding a job, freed in order by the done
  logic     [N_TAG-1:0] live_r;
  fft_tag_t             done_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      done_tag_r <= '0;
    end else begin
      if (o_job_done_valid) begin
        live_r[done_tag_r] <= 1'b0;
        done_tag_r         <= done_tag_r + 1'b1;
      end
      if (start) begin
        live_r[next_tag_r] <= 1'b1;
      end
    end
  end

  a_done_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_done_valid |-> live_r[done_tag_r] && (o_job_done == id_tab_r[done_tag_r]))
  else $error("tba_fft: job done %0d out of order", o_job_done);

  if (SAT_JOBS) begin : g_sat_job_check
    a_sat_job_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.sat_fft == (|o_sat_job_valid))
    else $error("tba_fft: saturation event and job lanes disagree");

    a_sat_job_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sat_job_valid & ~live_r) == '0)
    else $error("tba_fft: saturation named for entries %b with no job", o_sat_job_valid & ~live_r);

    // The id of a lane changes in the cycle after a start on its entry, which no event may use
    logic [N_TAG-1:0] started_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        started_r <= '0;
      end else begin
        started_r <= '0;
        if (start) begin
          started_r[next_tag_r] <= 1'b1;
        end
      end
    end

    a_sat_job_entry_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sat_job_valid & started_r) == '0)
    else $error("tba_fft: saturation named for entries %b as they were rewritten", started_r);
  end
`endif

endmodule
