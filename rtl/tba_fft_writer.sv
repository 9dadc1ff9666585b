// Output rounding of the IFFT and its bit-reversed writes into the page pool.
module tba_fft_writer
  import tba_pkg::*;
  import tba_fft_pkg::*;
#(
    parameter bit SAT_JOBS = 1'b0  // carry the job tag of every saturation
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_sop,
    // Read only with SAT_JOBS
    /* verilator lint_off UNUSEDSIGNAL */
    input  fft_tag_t                i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  page_list_t              i_pages,
    input  job_id_t                 i_id,
    input  cplx18_t                 i_data,
    output logic                    o_pool_we,
    output logic       [PAGE_W-1:0] o_pool_page,
    output logic       [       7:0] o_pool_addr,
    output cplx16_t                 o_pool_wdata,
    output logic                    o_done_valid,
    output job_id_t                 o_done,
    output logic                    o_sat,
    output fft_tag_t                o_sat_tag      // job of the saturated sample
);

  localparam int unsigned OUT_W = 16;
  localparam int unsigned RND_W = OUT_W + 1;
  localparam logic [FFT_POS_W-1:0] POS_LAST = '1;
  localparam logic signed [OUT_W-1:0] SAT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] SAT_MIN = ~SAT_MAX;

  // POSITION AND JOB
  logic       [FFT_POS_W-1:0] pos_r;
  logic       [FFT_POS_W-1:0] pos;
  logic       [FFT_POS_W-1:0] index;  // natural time index of this sample
  logic                       run_r;
  logic                       in_job;
  page_list_t                 pages_r;
  page_list_t                 pages;
  job_id_t                    id_r;

  assign pos    = i_sop ? '0 : pos_r;
  assign in_job = i_sop || run_r;
  assign pages  = i_sop ? i_pages : pages_r;
  assign index  = {<<{pos}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      run_r <= 1'b0;
    end else begin
      pos_r <= pos + 1'b1;
      run_r <= in_job && (pos != POS_LAST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sop) begin
      pages_r <= i_pages;
      id_r    <= i_id;
    end
  end

  // ROUND TO S2.13
  function automatic logic signed [RND_W-1:0] round_even(input logic signed [FFT_W-1:0] value);
    logic signed [RND_W-1:0] whole;
    logic                    up;
    whole = RND_W'($signed(value[FFT_W-1:FFT_GUARD]));
    up = value[FFT_GUARD-1] && ((|value[FFT_GUARD-2:0]) || whole[0]);
    return whole + $signed(RND_W'(up));
  endfunction

  logic signed [ RND_W-1:0] rnd_i_r;
  logic signed [ RND_W-1:0] rnd_q_r;
  logic        [PAGE_W-1:0] page_r;
  logic        [       7:0] addr_r;
  logic                     we_r;
  logic                     last_r;
  job_id_t                  last_id_r;

  always_ff @(posedge i_clk) begin
    rnd_i_r <= round_even(i_data.i);
    rnd_q_r <= round_even(i_data.q);
    page_r  <= pages[index[FFT_POS_W-1:8]];
    addr_r  <= index[7:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r   <= 1'b0;
      last_r <= 1'b0;
    end else begin
      we_r   <= in_job;
      last_r <= in_job && (pos == POS_LAST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_job && (pos == POS_LAST)) begin
      last_id_r <= i_sop ? i_id : id_r;
    end
  end

  // SATURATE AND WRITE
  function automatic logic fits(input logic signed [RND_W-1:0] value);
    return value[RND_W-1] == value[RND_W-2];
  endfunction

  function automatic logic signed [OUT_W-1:0] clip(input logic signed [RND_W-1:0] value);
    if (fits(value)) begin
      return $signed(value[OUT_W-1:0]);
    end
    return value[RND_W-1] ? SAT_MIN : SAT_MAX;
  endfunction

  logic                 pool_we_r;
  logic    [PAGE_W-1:0] pool_page_r;
  logic    [       7:0] pool_addr_r;
  cplx16_t              pool_wdata_r;
  logic                 done_valid_r;
  job_id_t              done_r;
  logic                 sat_r;
  logic                 last_written_r;

  always_ff @(posedge i_clk) begin
    pool_page_r    <= page_r;
    pool_addr_r    <= addr_r;
    pool_wdata_r.i <= clip(rnd_i_r);
    pool_wdata_r.q <= clip(rnd_q_r);
    if (last_r) begin
      done_r <= last_id_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_we_r      <= 1'b0;
      last_written_r <= 1'b0;
      done_valid_r   <= 1'b0;
      sat_r          <= 1'b0;
    end else begin
      pool_we_r      <= we_r;
      last_written_r <= last_r;
      done_valid_r   <= last_written_r;
      sat_r          <= we_r && !(fits(rnd_i_r) && fits(rnd_q_r));
    end
  end

  assign o_pool_we    = pool_we_r;
  assign o_pool_page  = pool_page_r;
  assign o_pool_addr  = pool_addr_r;
  assign o_pool_wdata = pool_wdata_r;
  assign o_done_valid = done_valid_r;
  assign o_done       = done_r;
  assign o_sat        = sat_r;

  // JOB OF THE SATURATION
  if (SAT_JOBS) begin : g_sat_job
    fft_tag_t tag_r;  // job of the sample in the rounding stage
    fft_tag_t sat_tag_r;

    always_ff @(posedge i_clk) begin
      if (i_sop) begin
        tag_r <= i_tag;
      end
      sat_tag_r <= tag_r;
    end

    assign o_sat_tag = sat_tag_r;
  end else begin : g_no_sat_job
    assign o_sat_tag = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sop |-> !run_r)
  else $error("tba_fft_writer: a job started before the previous one ended");

  a_done_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid_r |-> $past(pool_we_r))
  else $error("tba_fft_writer: done without the last write before it");

  if (SAT_JOBS) begin : g_sat_job_check
    a_sat_tag_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sat_r |-> !$isunknown(o_sat_tag))
    else $error("tba_fft_writer: saturation without a job tag");
  end
`endif

endmodule
