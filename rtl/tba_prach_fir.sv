// PRACH decimator by six: 7.68 Msps history per stream and one shared engine that computes requested outputs.
module tba_prach_fir
  import tba_pkg::*;
  import tba_rx_pkg::*;
#(
    parameter int unsigned SAMPLE_W = 20  // history sample, 2 bits below the s2.13 LSB
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    // 7.68 Msps samples of streams in an occasion of format 0 to 3
    input  logic                       i_wr,
    input  logic        [STREAM_W-1:0] i_wr_stream,
    input  logic                       i_wr_first,  // the occasion's first sample, a block centre
    input  logic signed [SAMPLE_W-1:0] i_wr_i,
    input  logic signed [SAMPLE_W-1:0] i_wr_q,
    input  logic                       i_req,       // output due at the centre 49 samples back
    // 1.28 Msps outputs, in the order of their requests
    output logic                       o_valid,
    output logic        [STREAM_W-1:0] o_stream,
    output cplx16_t                    o_iq,
    output logic                       o_sat,
    output logic                       o_busy
);

  // FILTER SHAPE
  // 99 taps h[-49] to h[49] in blocks of three samples centred on multiples of
  // three. Block b holds samples 3b - 1, 3b and 3b + 1, so an output at 3b
  // reads blocks b - 16 to b + 16, and blocks b - j and b + j meet in a pre-add.
  localparam int unsigned HALF_BLOCKS = 16;
  localparam int unsigned HALF_TAPS = 3 * HALF_BLOCKS + 2;  // h[0] to h[49]
  localparam int unsigned COEF_W = 18;
  localparam int unsigned SHIFT = 18;  // taps are integers over 2^18
  localparam int unsigned FRAC = 2;  // history bits below the LSB

  // Taps over 2^18, index 0 is the centre tap
  localparam logic [HALF_TAPS-1:0][COEF_W-1:0] TAP = {
    -18'sd179, -18'sd224, -18'sd228, -18'sd287, -18'sd237, -18'sd197, 18'sd90, 18'sd240, 18'sd393,
    18'sd493, 18'sd498, 18'sd389, -18'sd38, -18'sd376, -18'sd677, -18'sd904, -18'sd933, -18'sd764,
    -18'sd92, 18'sd509, 18'sd1100, 18'sd1513, 18'sd1634, 18'sd1363, 18'sd379, -18'sd649,
    -18'sd1691, -18'sd2444, -18'sd2736, -18'sd2351, -18'sd921, 18'sd775, 18'sd2584, 18'sd3963,
    18'sd4627, 18'sd4125, 18'sd2015, -18'sd877, -18'sd4194, -18'sd7014, -18'sd8710, -18'sd8296,
    -18'sd4916, 18'sd943, 18'sd9027, 18'sd18255, 18'sd27739, 18'sd35848, 18'sd41039, 18'sd42932
  };

  // HISTORY DEPTH
  // A request waits for at most the seven other streams (238 cycles) and
  // reads its oldest block first. In that time the stream writes at most
  // three more samples, all into the block after the newest one read, so 35
  // blocks hold every block still to be read.
  localparam int unsigned DEPTH = 2 * HALF_BLOCKS + 3;
  localparam int unsigned ENTRY_W = $clog2(DEPTH);
  localparam logic [ENTRY_W-1:0] ENTRY_LAST = ENTRY_W'(DEPTH - 1);
  localparam logic [ENTRY_W-1:0] OLDEST_OFFSET = ENTRY_W'(DEPTH - 2 * HALF_BLOCKS);

  localparam int unsigned PRE_W = SAMPLE_W + 1;
  localparam int unsigned PROD_W = PRE_W + COEF_W;
  localparam int unsigned ACC_W = 42;
  localparam int unsigned OUT_SHIFT = SHIFT + FRAC;
  localparam int unsigned ROUND_W = ACC_W - OUT_SHIFT;
  localparam int unsigned T_W = 6;
  localparam logic [T_W-1:0] T_ZERO = T_W'(2 * HALF_BLOCKS);  // the centre's empty left read
  localparam logic [T_W-1:0] T_LAST = T_W'(2 * HALF_BLOCKS + 1);

  typedef logic [2:0][2*SAMPLE_W-1:0] block_t;  // {q, i} at positions 0 to 2
  typedef logic [2:0][COEF_W-1:0] coefs_t;

  function automatic logic [ENTRY_W-1:0] next_entry(input logic [ENTRY_W-1:0] entry);
    return (entry == ENTRY_LAST) ? '0 : entry + 1'b1;
  endfunction

  function automatic logic [ENTRY_W-1:0] prev_entry(input logic [ENTRY_W-1:0] entry);
    return (entry == '0) ? ENTRY_LAST : entry - 1'b1;
  endfunction

  // Pair p < 16 is blocks b -+ j with j = 16 - p. Position 0 of the left
  // block pairs with position 2 of the right one (offset 3j + 1), position 1
  // with 1 (3j) and position 2 with 0 (3j - 1). The centre block enters as a
  // right block with a zero left one, so its ends take h[1] each. The table
  // is padded to 32 pairs so that no index passes its end.
  typedef coefs_t [31:0] pair_table_t;

  // Elaboration only, so its lines are kept out of the coverage count
  /*verilator coverage_off*/
  function automatic pair_table_t pair_table();
    pair_table_t table_value;
    table_value = '0;
    for (int p = 0; p < HALF_BLOCKS; p++) begin
      int j;
      j = HALF_BLOCKS - p;
      table_value[p] = {TAP[3*j-1], TAP[3*j], TAP[3*j+1]};
    end
    table_value[HALF_BLOCKS] = {TAP[1], TAP[0], TAP[1]};
    return table_value;
  endfunction
  /*verilator coverage_on*/

  localparam pair_table_t PAIR_COEF = pair_table();

  // WRITE POSITIONS
  logic [N_STREAM-1:0][ENTRY_W-1:0] wr_entry_r;
  logic [N_STREAM-1:0][        1:0] wr_pos_r;
  logic [ ENTRY_W-1:0]              wr_entry;
  logic [         1:0]              wr_pos;

  assign wr_entry = wr_entry_r[i_wr_stream];
  assign wr_pos   = i_wr_first ? 2'd1 : wr_pos_r[i_wr_stream];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_entry_r <= '0;
      wr_pos_r   <= '0;
    end else if (i_wr) begin
      if (wr_pos == 2'd2) begin
        wr_entry_r[i_wr_stream] <= next_entry(wr_entry);
        wr_pos_r[i_wr_stream]   <= 2'd0;
      end else begin
        wr_pos_r[i_wr_stream] <= wr_pos + 2'd1;
      end
    end
  end

  // REQUESTS
  // A request names the block completed by its write, the newest of the
  // output's blocks. The oldest one is 32 entries before it.
  logic [N_STREAM-1:0]              pend_r;
  logic [N_STREAM-1:0][ENTRY_W-1:0] pend_left_r;
  logic [N_STREAM-1:0][ENTRY_W-1:0] pend_right_r;
  logic [ ENTRY_W:0]                oldest_sum;
  logic [ ENTRY_W-1:0]              oldest;

  assign oldest_sum = {1'b0, wr_entry} + {1'b0, OLDEST_OFFSET};
  assign oldest     = (oldest_sum > (ENTRY_W + 1)'(ENTRY_LAST)) ? ENTRY_W'(oldest_sum - DEPTH) :
      ENTRY_W'(oldest_sum);

  // SERVICE
  logic                svc_busy_r;
  logic [STREAM_W-1:0] svc_stream_r;
  logic [     T_W-1:0] svc_t_r;
  logic [ ENTRY_W-1:0] svc_left_r;
  logic [ ENTRY_W-1:0] svc_right_r;
  logic [STREAM_W-1:0] rr_r;
  logic                pick_any;
  logic [STREAM_W-1:0] pick_stream;
  logic                pick;

  // Round robin from the stream after the last one picked
  always_comb begin
    pick_any    = 1'b0;
    pick_stream = '0;
    for (int off = N_STREAM - 1; off >= 0; off--) begin
      if (pend_r[STREAM_W'(32'(rr_r) + off)]) begin
        pick_any    = 1'b1;
        pick_stream = STREAM_W'(32'(rr_r) + off);
      end
    end
  end

  assign pick = pick_any && (!svc_busy_r || svc_t_r == T_LAST) && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= '0;
      svc_busy_r <= 1'b0;
      svc_t_r    <= '0;
      rr_r       <= '0;
    end else if (i_clear) begin
      pend_r     <= '0;
      svc_busy_r <= 1'b0;
      svc_t_r    <= '0;
    end else begin
      if (pick) begin
        pend_r[pick_stream] <= 1'b0;
        rr_r                <= pick_stream + 1'b1;
        svc_busy_r          <= 1'b1;
        svc_t_r             <= '0;
      end else if (svc_busy_r) begin
        svc_busy_r <= (svc_t_r != T_LAST);
        svc_t_r    <= svc_t_r + 1'b1;
      end
      if (i_wr && i_req) begin
        pend_r[i_wr_stream] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_left_r  <= '0;
      pend_right_r <= '0;
      svc_stream_r <= '0;
      svc_left_r   <= '0;
      svc_right_r  <= '0;
    end else begin
      if (i_wr && i_req) begin
        pend_left_r[i_wr_stream]  <= oldest;
        pend_right_r[i_wr_stream] <= wr_entry;
      end
      if (pick) begin
        svc_stream_r <= pick_stream;
        svc_left_r   <= pend_left_r[pick_stream];
        svc_right_r  <= pend_right_r[pick_stream];
      end else if (svc_busy_r) begin
        if (svc_t_r < T_ZERO) begin
          if (svc_t_r[0]) begin
            svc_right_r <= prev_entry(svc_right_r);
          end else begin
            svc_left_r <= next_entry(svc_left_r);
          end
        end
      end
    end
  end

  // READS
  // Even steps read a left block, odd steps the right one, step 32 reads
  // nothing (the centre's zero left block) and step 33 reads the centre,
  // where the left pointer ends.
  typedef enum logic [1:0] {
    RD_NONE  = 2'd0,
    RD_LEFT  = 2'd1,
    RD_RIGHT = 2'd2,
    RD_ZERO  = 2'd3
  } rd_kind_e;

  typedef struct packed {
    rd_kind_e            kind;
    logic [4:0]          pair;
    logic [STREAM_W-1:0] stream;
  } rd_tag_t;

  rd_tag_t              rd_tag;
  logic                 rd_en;
  logic [ENTRY_W-1:0]   rd_entry;

  always_comb begin
    rd_tag        = '0;
    rd_tag.stream = svc_stream_r;
    rd_tag.pair   = svc_t_r[5:1];
    rd_en         = 1'b0;
    rd_entry      = svc_left_r;
    if (svc_busy_r && !i_clear) begin
      if (svc_t_r == T_ZERO) begin
        rd_tag.kind = RD_ZERO;
      end else if (svc_t_r == T_LAST || svc_t_r[0]) begin
        rd_tag.kind = RD_RIGHT;
        rd_en       = 1'b1;
        rd_entry    = (svc_t_r == T_LAST) ? svc_left_r : svc_right_r;
      end else begin
        rd_tag.kind = RD_LEFT;
        rd_en       = 1'b1;
      end
    end
  end

  // HISTORY MEMORIES
  // One register file per stream and block position, so a sample write and a
  // block read never share a port.
  logic [N_STREAM-1:0][2:0][2*SAMPLE_W-1:0] rd_data;

  for (genvar st = 0; st < N_STREAM; st++) begin : g_stream
    for (genvar pos = 0; pos < 3; pos++) begin : g_pos
      tba_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(2 * SAMPLE_W)
      ) u_hist (
          .i_clk  (i_clk),
          .i_we   (i_wr && (i_wr_stream == STREAM_W'(st)) && (wr_pos == 2'(pos))),
          .i_waddr(wr_entry),
          .i_wdata({i_wr_q, i_wr_i}),
          .i_re   (rd_en && (svc_stream_r == STREAM_W'(st))),
          .i_raddr(rd_entry),
          .o_rdata(rd_data[st][pos])
      );
    end
  end

  rd_tag_t tag1_r;
  rd_tag_t tag2_r;
  block_t  blk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag1_r <= '0;
      tag2_r <= '0;
    end else begin
      tag1_r <= rd_tag;
      tag2_r <= tag1_r;
      if (i_clear) begin
        tag1_r.kind <= RD_NONE;
        tag2_r.kind <= RD_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    blk_r <= rd_data[tag1_r.stream];
  end

  // PRE-ADD
  typedef struct packed {
    logic                first;
    logic                last;
    logic [STREAM_W-1:0] stream;
  } tri_tag_t;

  block_t                   left_r;
  logic signed [PRE_W-1:0]  pre_i_r  [3];
  logic signed [PRE_W-1:0]  pre_q_r  [3];
  coefs_t                   coef_r;
  logic                     pre_valid_r;
  tri_tag_t                 pre_tag_r;

  function automatic logic signed [PRE_W-1:0] widen(input logic [SAMPLE_W-1:0] value);
    return PRE_W'($signed(value));
  endfunction

  always_ff @(posedge i_clk) begin
    if (tag2_r.kind == RD_LEFT) begin
      left_r <= blk_r;
    end else if (tag2_r.kind == RD_ZERO) begin
      left_r <= '0;
    end
  end

  // The triple's tag stays with it for both of its cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r <= 1'b0;
    end else begin
      pre_valid_r <= (tag2_r.kind == RD_RIGHT) && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag2_r.kind == RD_RIGHT) begin
      pre_tag_r.first  <= (tag2_r.pair == '0);
      pre_tag_r.last   <= (tag2_r.pair == 5'(HALF_BLOCKS));
      pre_tag_r.stream <= tag2_r.stream;
      for (int k = 0; k < 3; k++) begin
        pre_i_r[k] <= widen(left_r[k][SAMPLE_W-1:0]) + widen(blk_r[2-k][SAMPLE_W-1:0]);
        pre_q_r[k] <= widen(left_r[k][2*SAMPLE_W-1:SAMPLE_W]) +
            widen(blk_r[2-k][2*SAMPLE_W-1:SAMPLE_W]);
      end
      coef_r <= PAIR_COEF[tag2_r.pair];
    end
  end

  // MULTIPLY AND ACCUMULATE
  // Each pre-added triple stays two cycles: its I parts are multiplied in the
  // first and its Q parts in the second, on the same three multipliers.
  typedef struct packed {
    logic                valid;
    logic                is_q;
    logic                first;
    logic                last;
    logic [STREAM_W-1:0] stream;
  } mac_tag_t;

  logic                      second_r;
  logic signed [PRE_W-1:0]   mul_in   [3];
  logic signed [PROD_W-1:0]  mul1_r   [3];
  logic signed [PROD_W-1:0]  mul2_r   [3];
  logic signed [PROD_W+1:0]  sum01_r;
  logic signed [PROD_W+1:0]  sum2_r;
  logic signed [PROD_W+1:0]  sum_r;
  logic signed [ACC_W-1:0]   acc_i_r;
  logic signed [ACC_W-1:0]   acc_q_r;
  mac_tag_t                  mac_tag_r[1:5];
  mac_tag_t                  mul_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
    end else begin
      second_r <= pre_valid_r && !i_clear;
    end
  end

  always_comb begin
    mul_tag = '{
        valid: pre_valid_r || second_r,
        is_q: second_r,
        first: pre_tag_r.first,
        last: pre_tag_r.last,
        stream: pre_tag_r.stream
    };
    for (int k = 0; k < 3; k++) begin
      mul_in[k] = second_r ? pre_q_r[k] : pre_i_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 3; k++) begin
      mul1_r[k] <= PROD_W'(mul_in[k] * $signed(coef_r[k]));
      mul2_r[k] <= mul1_r[k];
    end
    sum01_r <= (PROD_W + 2)'(mul2_r[0]) + (PROD_W + 2)'(mul2_r[1]);
    sum2_r  <= (PROD_W + 2)'(mul2_r[2]);
    sum_r   <= sum01_r + sum2_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= 5; s++) begin
        mac_tag_r[s] <= '0;
      end
    end else begin
      mac_tag_r[1] <= mul_tag;
      for (int s = 2; s <= 5; s++) begin
        mac_tag_r[s] <= mac_tag_r[s-1];
      end
      if (i_clear) begin
        for (int s = 1; s <= 5; s++) begin
          mac_tag_r[s].valid <= 1'b0;
        end
      end
    end
  end

  // mac_tag_r[4] goes with sum_r
  always_ff @(posedge i_clk) begin
    if (mac_tag_r[4].valid) begin
      if (mac_tag_r[4].is_q) begin
        acc_q_r <= mac_tag_r[4].first ? ACC_W'(sum_r) : acc_q_r + ACC_W'(sum_r);
      end else begin
        acc_i_r <= mac_tag_r[4].first ? ACC_W'(sum_r) : acc_i_r + ACC_W'(sum_r);
      end
    end
  end

  // ROUND AND SATURATE
  // The centre's Q sum lands one cycle after its I sum, and the next
  // output's first I sum one cycle later still, so both totals are read in
  // the cycle in between.
  localparam logic signed [ACC_W-1:0] HALF_LSB = ACC_W'(1) <<< (OUT_SHIFT - 1);

  logic                      done;
  logic                      round_valid_r;
  logic [STREAM_W-1:0]       round_stream_r;
  logic signed [ROUND_W-1:0] round_i_r;
  logic signed [ROUND_W-1:0] round_q_r;
  logic                      out_valid_r;
  logic [STREAM_W-1:0]       out_stream_r;
  cplx16_t                   out_iq_r;
  logic                      out_sat_r;

  assign done = mac_tag_r[5].valid && mac_tag_r[5].is_q && mac_tag_r[5].last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_valid_r <= 1'b0;
      out_valid_r   <= 1'b0;
      out_sat_r     <= 1'b0;
    end else begin
      round_valid_r <= done && !i_clear;
      out_valid_r   <= round_valid_r && !i_clear;
      out_sat_r     <= round_valid_r && !i_clear
          && (out_of_s16(SAT_IN_W'(round_i_r)) || out_of_s16(SAT_IN_W'(round_q_r)));
    end
  end

  always_ff @(posedge i_clk) begin
    round_stream_r <= mac_tag_r[5].stream;
    round_i_r      <= ROUND_W'((acc_i_r + HALF_LSB) >>> OUT_SHIFT);
    round_q_r      <= ROUND_W'((acc_q_r + HALF_LSB) >>> OUT_SHIFT);
    out_stream_r   <= round_stream_r;
    out_iq_r.i     <= sat_s16(SAT_IN_W'(round_i_r));
    out_iq_r.q     <= sat_s16(SAT_IN_W'(round_q_r));
  end

  assign o_valid  = out_valid_r;
  assign o_stream = out_stream_r;
  assign o_iq     = out_iq_r;
  assign o_sat    = out_sat_r;
  assign o_busy   = (pend_r != '0) || svc_busy_r || (tag2_r.kind != RD_NONE) || pre_valid_r ||
      second_r || mac_tag_r[1].valid || mac_tag_r[2].valid || mac_tag_r[3].valid ||
      mac_tag_r[4].valid || mac_tag_r[5].valid || round_valid_r || out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic fits_acc(logic [2:0] top);
    return top == '0 || top == '1;
  endfunction

  a_req_on_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr && i_req) |-> (wr_pos == 2'd2))
  else $error("tba_prach_fir: request of stream %0d off a block end", i_wr_stream);

  a_req_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr && i_req) |-> !pend_r[i_wr_stream])
  else $error("tba_prach_fir: stream %0d request while its previous one waits", i_wr_stream);

  a_req_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> i_wr)
  else $error("tba_prach_fir: request without a sample");

  // A write never lands on the oldest block that a waiting or running output still reads
  a_no_overwrite_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr && pend_r[i_wr_stream] && !(pick && pick_stream == i_wr_stream)) |->
    (wr_entry != pend_left_r[i_wr_stream]))
  else $error("tba_prach_fir: stream %0d history overwritten before its output", i_wr_stream);

  a_no_overwrite_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr && svc_busy_r && svc_stream_r == i_wr_stream && svc_t_r != T_ZERO && !svc_t_r[0]) |->
    (wr_entry != svc_left_r))
  else $error("tba_prach_fir: stream %0d history overwritten while it is read", i_wr_stream);

  // DEPTH is no power of two, so the history's address can name words past its end
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> (wr_entry <= ENTRY_LAST))
  else $error("tba_prach_fir: history write of word %0d past its end", wr_entry);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> (rd_entry <= ENTRY_LAST))
  else $error("tba_prach_fir: history read of word %0d past its end", rd_entry);

  a_acc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> fits_acc(
      acc_i_r[ACC_W-1:ACC_W-3]
  ) && fits_acc(
      acc_q_r[ACC_W-1:ACC_W-3]
  ))
  else $error("tba_prach_fir: accumulator near its range");

  c_seven_waiting : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    svc_busy_r && $countones(pend_r) == N_STREAM - 1);
`endif

endmodule
