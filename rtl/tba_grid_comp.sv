// Block-floating-point compressor from grid beats to one 220-bit word per resource block.
module tba_grid_comp
  import tba_pkg::*;
  import tba_grid_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_wvalid,
    input  grid_beat_t i_wbeat,
    output logic       o_wready,

    output logic                   o_word_valid,
    output logic [SLOT_ADDR_W-1:0] o_word_addr,
    output logic [GRID_WORD_W-1:0] o_word,
    input  logic                   i_word_ack,

    output logic [N_STREAM-1:0] o_pend_slots,
    output logic                o_busy
);

  localparam int unsigned VALS = BEAT_VALS;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned LANE_BITS = VALS * MANT_W;

  // INPUT REGISTER
  logic       in_valid_r;
  grid_beat_t in_beat_r;
  logic       wready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_wvalid && wready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wvalid && wready_r) begin
      in_beat_r <= i_wbeat;
    end
  end

  // FIT MASK
  logic                   s1_valid_r;
  grid_beat_t             s1_beat_r;
  logic       [N_EXP-1:0] s1_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      s1_beat_r <= in_beat_r;
      s1_mask_r <= beat_fit_mask(in_beat_r.data);
    end
  end

  // RB ASSEMBLY
  logic [   N_EXP-1:0]                 acc_mask_r;
  logic [         1:0][AXI_DATA_W-1:0] hold_r;
  logic [STREAM_W-1:0]                 run_slot_r;
  logic [    RB_W-1:0]                 run_rb_r;
  logic [         1:0]                 run_next_r;  // beat expected next inside the RB
  logic                                rb_done;

  assign rb_done = s1_valid_r && (s1_beat_r.beat == 2'd2) && (run_next_r == 2'd2) &&
                   (run_slot_r == s1_beat_r.slot) && (run_rb_r == s1_beat_r.rb);

  // A beat that breaks the 0, 1, 2 order of one RB restarts the assembly.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_next_r <= 2'd0;
    end else if (s1_valid_r) begin
      if (s1_beat_r.beat == 2'd0) begin
        run_next_r <= 2'd1;
      end else if ((s1_beat_r.beat == run_next_r) && (run_slot_r == s1_beat_r.slot) &&
                   (run_rb_r == s1_beat_r.rb) && (run_next_r == 2'd1)) begin
        run_next_r <= 2'd2;
      end else begin
        run_next_r <= 2'd0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      if (s1_beat_r.beat == 2'd0) begin
        acc_mask_r <= s1_mask_r;
        hold_r[0]  <= s1_beat_r.data;
        run_slot_r <= s1_beat_r.slot;
        run_rb_r   <= s1_beat_r.rb;
      end else if (s1_beat_r.beat == 2'd1) begin
        acc_mask_r <= acc_mask_r & s1_mask_r;
        hold_r[1]  <= s1_beat_r.data;
      end
    end
  end

  // LANE SEQUENCER
  logic [            2:0][AXI_DATA_W-1:0] rb_data_r;
  logic [      EXP_W-1:0]                 rb_exp_r;
  logic [SLOT_ADDR_W-1:0]                 rb_addr_r;
  logic [   STREAM_W-1:0]                 rb_slot_r;
  logic [            1:0]                 lane_cnt_r;
  logic                                   lane_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_busy_r <= 1'b0;
      lane_cnt_r  <= 2'd0;
    end else if (rb_done) begin
      lane_busy_r <= 1'b1;
      lane_cnt_r  <= 2'd0;
    end else if (lane_busy_r) begin
      lane_cnt_r  <= lane_cnt_r + 2'd1;
      lane_busy_r <= (lane_cnt_r != 2'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_done) begin
      rb_data_r <= {s1_beat_r.data, hold_r[1], hold_r[0]};
      rb_exp_r  <= pick_exp(acc_mask_r & s1_mask_r);
      rb_addr_r <= slot_base(run_slot_r) + SLOT_ADDR_W'(run_rb_r);
      rb_slot_r <= run_slot_r;
    end
  end

  // ROUNDING ADD
  logic                        l1_valid_r;
  logic                        l1_last_r;
  logic                        l1_lane_r;
  logic      [      EXP_W-1:0] l1_exp_r;
  logic      [SLOT_ADDR_W-1:0] l1_addr_r;
  logic      [   STREAM_W-1:0] l1_slot_r;
  comp_sum_t [       VALS-1:0] l1_sum_r;
  comp_sum_t                   round_add;

  assign round_add = round_bias(rb_exp_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r <= 1'b0;
    end else begin
      l1_valid_r <= lane_busy_r;
    end
  end

  logic [AXI_DATA_W-1:0] lane_data;

  always_comb begin
    case (lane_cnt_r)
      2'd1:    lane_data = rb_data_r[1];
      2'd2:    lane_data = rb_data_r[2];
      default: lane_data = rb_data_r[0];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (lane_busy_r) begin
      l1_last_r <= (lane_cnt_r == 2'd2);
      l1_lane_r <= lane_cnt_r[0];
      l1_exp_r  <= rb_exp_r;
      l1_addr_r <= rb_addr_r;
      l1_slot_r <= rb_slot_r;
      for (int unsigned j = 0; j < VALS; j++) begin
        l1_sum_r[j] <= comp_sum_t'(comp_val_t'(lane_data[16*j+:16])) + round_add;
      end
    end
  end

  // SHIFT AND SATURATE
  logic [LANE_BITS-1:0] lane_mant;

  always_comb begin
    for (int unsigned j = 0; j < VALS; j++) begin
      lane_mant[MANT_W*j+:MANT_W] = mant_of(l1_sum_r[j], l1_exp_r);
    end
  end

  logic [1:0][LANE_BITS-1:0] word_lanes_r;
  logic                      word_valid;

  assign word_valid = l1_valid_r && l1_last_r;

  always_ff @(posedge i_clk) begin
    if (l1_valid_r && !l1_last_r) begin
      word_lanes_r[l1_lane_r] <= lane_mant;
    end
  end

  // WORD FIFO
  logic [ FIFO_DEPTH-1:0][GRID_WORD_W-1:0] fifo_word_r;
  logic [ FIFO_DEPTH-1:0][SLOT_ADDR_W-1:0] fifo_addr_r;
  logic                                    fifo_wr_ptr_r;
  logic                                    fifo_rd_ptr_r;
  logic [            1:0]                  fifo_cnt_r;
  logic [            1:0]                  fifo_cnt_nxt;
  logic                                    fifo_pop;
  logic [GRID_WORD_W-1:0]                  new_word;

  assign new_word = {lane_mant, word_lanes_r[1], word_lanes_r[0], l1_exp_r};
  assign fifo_pop = i_word_ack;
  assign fifo_cnt_nxt = fifo_cnt_r + 2'(word_valid) - 2'(fifo_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_ptr_r <= 1'b0;
      fifo_rd_ptr_r <= 1'b0;
      fifo_cnt_r    <= 2'd0;
      wready_r      <= 1'b0;
    end else begin
      fifo_cnt_r <= fifo_cnt_nxt;
      if (word_valid) fifo_wr_ptr_r <= !fifo_wr_ptr_r;
      if (fifo_pop) fifo_rd_ptr_r <= !fifo_rd_ptr_r;
      wready_r <= (fifo_cnt_nxt < 2'(FIFO_DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_valid) begin
      fifo_word_r[fifo_wr_ptr_r] <= new_word;
      fifo_addr_r[fifo_wr_ptr_r] <= l1_addr_r;
    end
  end

  assign o_word_valid = (fifo_cnt_r != 2'd0);
  assign o_word       = fifo_word_r[fifo_rd_ptr_r];
  assign o_word_addr  = fifo_addr_r[fifo_rd_ptr_r];
  // Gated with the reset so that ready is low in the first reset cycle too.
  assign o_wready     = wready_r && i_rst_n;
  // SLOTS WITH WORDS STILL AHEAD OF THE FIFO
  always_comb begin
    o_pend_slots = '0;
    if (in_valid_r) o_pend_slots[in_beat_r.slot] = 1'b1;
    if (s1_valid_r) o_pend_slots[s1_beat_r.slot] = 1'b1;
    if (lane_busy_r) o_pend_slots[rb_slot_r] = 1'b1;
    if (l1_valid_r) o_pend_slots[l1_slot_r] = 1'b1;
  end

  assign o_busy       = in_valid_r || s1_valid_r || lane_busy_r || l1_valid_r || o_word_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   word_valid |-> (fifo_cnt_r < 2'(FIFO_DEPTH)) || fifo_pop)
  else $error("tba_grid_comp: word FIFO overflow");

  a_ack_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_ack |-> o_word_valid)
  else $error("tba_grid_comp: write ack without a word");

  a_lane_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rb_done |-> !lane_busy_r || (lane_cnt_r == 2'd2))
  else $error("tba_grid_comp: RB completed while the lanes were busy");

  a_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_wvalid && wready_r) |-> (i_wbeat.beat != 2'd3) && (i_wbeat.rb < RB_W'(MAX_RB)))
  else $error("tba_grid_comp: beat or RB index out of range");
`endif

endmodule
