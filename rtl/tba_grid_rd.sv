// Bin sequencer that reads a slot RB by RB and decodes it into the 2048 IFFT bins.
module tba_grid_rd
  import tba_pkg::*;
  import tba_grid_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_job_start_valid,
    input  ifft_job_t i_job_start,
    output logic      o_job_start_ready,

    output logic                               o_rd_en,
    output logic [SLOT_ADDR_W-1:0]             o_rd_addr,
    input  logic [GRID_WORD_W-1:0]             i_rd_data,
    input  logic [   N_STREAM-1:0]             i_wr_pend,
    input  logic [   N_STREAM-1:0][MAX_RB-1:0] i_rb_written,

    output logic                     o_bin_valid,
    output cplx16_t                  o_bin,
    output logic                     o_bin_sop,
    output ifft_job_t                o_bin_job,
    output logic      [N_STREAM-1:0] o_slot_free,

    output logic o_busy
);

  localparam int unsigned SC_W = 4;
  localparam int unsigned HALF_W = 10;  // 6N up to 600
  localparam int unsigned RB_SPAN = 2 ** RB_W;  // every value of an RB index

  typedef enum logic [1:0] {
    REG_DC    = 2'd0,
    REG_UPPER = 2'd1,
    REG_GAP   = 2'd2,
    REG_LOWER = 2'd3
  } region_e;

  // JOB QUEUE
  logic      q_valid_r;
  logic      q_ready_r;
  ifft_job_t q_job_r;
  logic      load;
  logic      q_take;
  logic      q_valid_nxt;

  assign q_take = i_job_start_valid && q_ready_r;

  always_comb begin
    q_valid_nxt = q_valid_r;
    if (q_take) begin
      q_valid_nxt = 1'b1;
    end else if (load) begin
      q_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
      q_ready_r <= 1'b0;
    end else begin
      q_valid_r <= q_valid_nxt;
      q_ready_r <= !q_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_take) begin
      q_job_r <= i_job_start;
    end
  end

  assign o_job_start_ready = q_ready_r;

  // JOB CONSTANTS
  logic                        active_r;
  ifft_job_t                   job_r;
  logic      [     HALF_W-1:0] half_r;  // 6N
  logic      [     NFFT_W-1:0] lower_r;  // 2048 - 6N
  logic      [         RB_W:0] rb_end_r;  // first_rb + rb_cnt
  logic      [SLOT_ADDR_W-1:0] base_r;
  logic      [    RB_SPAN-1:0] written_r;  // ones above the last RB
  logic      [     HALF_W-1:0] q_half;

  assign q_half = (HALF_W'(q_job_r.n_rb) << 2) + (HALF_W'(q_job_r.n_rb) << 1);

  // SEQUENCER
  logic    [NFFT_W-1:0] bin_r;
  logic    [  RB_W-1:0] rb_r;
  logic    [  SC_W-1:0] re_r;
  region_e              region;
  logic                 last_bin;
  logic    [  RB_W-1:0] rb_cur;
  logic    [  SC_W-1:0] re_cur;
  logic                 rb_first;
  logic                 rb_written;
  logic                 in_range;
  logic                 read_now;

  assign last_bin = active_r && (bin_r == NFFT_W'(NFFT - 1));
  // A job whose last RB is still in the compressor would read the slot before that RB lands
  // (its first read comes two cycles after the load), so the load waits for the slot's words.
  assign load = q_valid_r && (!active_r || last_bin) && !i_wr_pend[q_job_r.id.stream];

  always_comb begin
    if (bin_r == '0) begin
      region = REG_DC;
    end else if (bin_r <= NFFT_W'(half_r)) begin
      region = REG_UPPER;
    end else if (bin_r < lower_r) begin
      region = REG_GAP;
    end else begin
      region = REG_LOWER;
    end
  end

  // The first bin of each half starts its own RB and RE; later bins follow the counters.
  // The written bit is selected beside rb_cur, from the same registers, so that its
  // multiplexer stays off the path into the RAM address.
  always_comb begin
    rb_first   = 1'b0;
    rb_cur     = rb_r;
    re_cur     = re_r;
    rb_written = written_r[rb_r];
    if (region == REG_UPPER && bin_r == NFFT_W'(1'b1)) begin
      rb_first   = 1'b1;
      rb_cur     = job_r.n_rb >> 1;
      re_cur     = job_r.n_rb[0] ? 4'd6 : 4'd0;
      rb_written = written_r[job_r.n_rb>>1];
    end else if (region == REG_LOWER && bin_r == lower_r) begin
      rb_first   = 1'b1;
      rb_cur     = '0;
      re_cur     = '0;
      rb_written = written_r[0];
    end
  end

  assign in_range = ({1'b0, rb_cur} >= {1'b0, job_r.first_rb}) && ({1'b0, rb_cur} < rb_end_r);
  assign read_now = active_r && (region == REG_UPPER || region == REG_LOWER) &&
                    (rb_first || re_cur == '0) && in_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      bin_r    <= '0;
    end else if (load) begin
      active_r <= 1'b1;
      bin_r    <= '0;
    end else if (active_r) begin
      bin_r    <= bin_r + NFFT_W'(1'b1);
      active_r <= !last_bin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      job_r     <= q_job_r;
      half_r    <= q_half;
      lower_r   <= NFFT_W'(NFFT - 32'(q_half));
      rb_end_r  <= {1'b0, q_job_r.first_rb} + {1'b0, q_job_r.rb_cnt};
      base_r    <= slot_base(q_job_r.id.stream);
      written_r <= {{(RB_SPAN - MAX_RB) {1'b1}}, i_rb_written[q_job_r.id.stream]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (re_cur == SC_W'(SC_PER_RB - 1)) begin
      re_r <= '0;
      rb_r <= rb_cur + RB_W'(1'b1);
    end else begin
      re_r <= re_cur + SC_W'(1'b1);
      rb_r <= rb_cur;
    end
  end

  assign o_rd_en   = read_now;
  assign o_rd_addr = base_r + SLOT_ADDR_W'(rb_cur);

  // P1: RAM ACCESS
  logic            p1_valid_r;
  logic            p1_sop_r;
  logic            p1_zero_r;
  logic            p1_load_r;
  logic [SC_W-1:0] p1_re_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_sop_r  <= (bin_r == '0);
    p1_zero_r <= !((region == REG_UPPER || region == REG_LOWER) && in_range && rb_written);
    p1_load_r <= read_now;
    p1_re_r   <= re_cur;
  end

  // P2: REGISTERED WORD
  logic                   p2_valid_r;
  logic                   p2_sop_r;
  logic                   p2_zero_r;
  logic [       SC_W-1:0] p2_re_r;
  logic [GRID_WORD_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_sop_r  <= p1_sop_r;
    p2_zero_r <= p1_zero_r;
    p2_re_r   <= p1_re_r;
    if (p1_load_r) begin
      word_r <= i_rd_data;
    end
  end

  // P3: RE SELECT
  logic                     p3_valid_r;
  logic                     p3_sop_r;
  logic                     p3_zero_r;
  logic        [       2:0] p3_exp_r;  // exponent 0 to 7
  logic signed [MANT_W-1:0] p3_mant_i_r;
  logic signed [MANT_W-1:0] p3_mant_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
    end
  end

  logic [2*MANT_W-1:0] re_pair;

  always_comb begin
    re_pair = word_r[EXP_W+:2*MANT_W];
    for (int unsigned r = 1; r < SC_PER_RB; r++) begin
      if (p2_re_r == SC_W'(r)) re_pair = word_r[EXP_W+2*MANT_W*r+:2*MANT_W];
    end
  end

  always_ff @(posedge i_clk) begin
    p3_sop_r    <= p2_sop_r;
    p3_zero_r   <= p2_zero_r;
    p3_exp_r    <= word_r[2:0];
    p3_mant_i_r <= signed'(re_pair[MANT_W-1:0]);
    p3_mant_q_r <= signed'(re_pair[2*MANT_W-1:MANT_W]);
  end

  // P4: SHIFT AND OUTPUT
  logic    bin_valid_r;
  logic    bin_sop_r;
  cplx16_t bin_r_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_valid_r <= 1'b0;
      bin_sop_r   <= 1'b0;
    end else begin
      bin_valid_r <= p3_valid_r;
      bin_sop_r   <= p3_valid_r && p3_sop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p3_zero_r) begin
      bin_r_out <= '0;
    end else begin
      bin_r_out.i <= 16'(signed'(p3_mant_i_r)) <<< p3_exp_r;
      bin_r_out.q <= 16'(signed'(p3_mant_q_r)) <<< p3_exp_r;
    end
  end

  // The sequencer is three bins ahead and still on the same job when bin 0 leaves P3.
  ifft_job_t bin_job_r;

  always_ff @(posedge i_clk) begin
    if (p3_valid_r && p3_sop_r) begin
      bin_job_r <= job_r;
    end
  end

  // SLOT RELEASE
  logic [N_STREAM-1:0] slot_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= '0;
    end else begin
      slot_free_r <= '0;
      if (last_bin) begin
        slot_free_r[job_r.id.stream] <= 1'b1;
      end
    end
  end

  assign o_bin_valid = bin_valid_r;
  assign o_bin       = bin_r_out;
  assign o_bin_sop   = bin_sop_r;
  assign o_bin_job   = bin_job_r;
  assign o_slot_free = slot_free_r;
  assign o_busy      = q_valid_r || active_r || p1_valid_r || p2_valid_r || p3_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (q_valid_r && !load) |=> q_valid_r && $stable(
      q_job_r
  ))
  else $error("tba_grid_rd: queued job lost");

  a_job_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   q_take |->
                   (i_job_start.n_rb <= RB_W'(MAX_RB)) &&
                   ({1'b0, i_job_start.first_rb} + {1'b0, i_job_start.rb_cnt} <=
                    {1'b0, i_job_start.n_rb}))
  else $error("tba_grid_rd: job RB range beyond the carrier");

  a_sop_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |=> active_r && (bin_r == '0))
  else $error("tba_grid_rd: job did not start at bin 0");
`endif

endmodule
