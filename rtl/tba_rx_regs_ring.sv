// Registers of one receive slot ring.
module tba_rx_regs_ring
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter addr_t BASE = RX_REG_RING_BASE
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_wr_fire,
    input  addr_t                            i_wr_addr,
    input  word_t                            i_wr_data,
    input  strb_t                            i_wr_strb,
    output logic                             o_wr_ok,
    input  addr_t                            i_rd_addr,
    output word_t                            o_rd_data,
    output logic                             o_rd_hit,
    output rx_ring_cfg_t                     o_cfg,
    output logic                             o_run,
    output logic                             o_clr,
    output logic         [RX_RING_IDX_W-1:0] o_cons,
    input  logic         [RX_RING_IDX_W-1:0] i_prod,
    input  logic         [              1:0] i_state,
    input  logic         [RX_RING_IDX_W-1:0] i_err_slot,
    input  logic         [             31:0] i_seq
);

  // CONSTANTS
  localparam int unsigned OFFSET_W = $clog2(RX_REG_RING_STRIDE);
  localparam int unsigned WORD_W = OFFSET_W - 2;
  localparam int unsigned ALIGN_W = 6;  // bases and strides in 64-byte units
  localparam int unsigned LO_W = 32 - ALIGN_W;
  localparam int unsigned HI_W = AXI_ADDR_W - 32;
  localparam int unsigned STEP_W = STRIDE_W - ALIGN_W;
  localparam addr_t BLOCK_MASK = ~(RX_REG_RING_STRIDE - addr_t'(1));
  localparam word_t SLOTS_MIN = 2;
  localparam word_t SLOTS_MAX = 1 << RX_RING_IDX_W;

  typedef logic [WORD_W-1:0] word_sel_t;

  localparam word_sel_t W_BASE_LO = RXR_BASE_LO[OFFSET_W-1:2];
  localparam word_sel_t W_BASE_HI = RXR_BASE_HI[OFFSET_W-1:2];
  localparam word_sel_t W_SLOTS = RXR_SLOTS[OFFSET_W-1:2];
  localparam word_sel_t W_SLOT_STRIDE = RXR_SLOT_STRIDE[OFFSET_W-1:2];
  localparam word_sel_t W_BLOCK_STRIDE = RXR_BLOCK_STRIDE[OFFSET_W-1:2];
  localparam word_sel_t W_PROD = RXR_PROD[OFFSET_W-1:2];
  localparam word_sel_t W_CONS = RXR_CONS[OFFSET_W-1:2];
  localparam word_sel_t W_CTRL = RXR_CTRL[OFFSET_W-1:2];
  localparam word_sel_t W_STATUS = RXR_STATUS[OFFSET_W-1:2];
  localparam word_sel_t W_ERR_SLOT = RXR_ERR_SLOT[OFFSET_W-1:2];
  localparam word_sel_t W_SEQ = RXR_SEQ[OFFSET_W-1:2];

  // REGISTER STATE
  logic [LO_W-1:0] base_lo_r;
  logic [LO_W-1:0] base_lo_nxt;
  logic [HI_W-1:0] base_hi_r;
  logic [HI_W-1:0] base_hi_nxt;
  logic [RX_RING_IDX_W:0] slots_r;
  logic [RX_RING_IDX_W:0] slots_nxt;
  logic [STEP_W-1:0] slot_step_r;
  logic [STEP_W-1:0] slot_step_nxt;
  logic [STEP_W-1:0] block_step_r;
  logic [STEP_W-1:0] block_step_nxt;
  logic [RX_RING_IDX_W-1:0] cons_r;
  logic [RX_RING_IDX_W-1:0] cons_nxt;
  logic run_r;
  logic run_nxt;
  logic clr_r;
  logic clr_nxt;
  logic [1:0] state_r;

  // DECODE
  logic placement_open;
  logic error_entry;
  logic wr_here;
  word_sel_t wr_word;
  word_sel_t rd_word;
  word_t base_lo_word;
  word_t base_hi_word;
  word_t slots_word;
  word_t slot_stride_word;
  word_t block_stride_word;

  // Placement changes only while the DMA leaves the ring alone
  assign placement_open = (i_state == RXR_STOPPED) || (i_state == RXR_ERROR);
  assign error_entry = (i_state == RXR_ERROR) && (state_r != RXR_ERROR);
  assign wr_here = i_wr_fire && ((i_wr_addr & BLOCK_MASK) == BASE);
  assign wr_word = i_wr_addr[OFFSET_W-1:2];
  assign rd_word = i_rd_addr[OFFSET_W-1:2];

  assign base_lo_word = {base_lo_r, ALIGN_W'(0)};
  assign base_hi_word = word_t'(base_hi_r);
  assign slots_word = word_t'(slots_r);
  assign slot_stride_word = word_t'({slot_step_r, ALIGN_W'(0)});
  assign block_stride_word = word_t'({block_step_r, ALIGN_W'(0)});

  // WRITES
  always_comb begin
    word_t merged;
    /* verilator lint_off UNUSEDSIGNAL */
    word_t placed;  // low bits and bits above a field are dropped
    /* verilator lint_on UNUSEDSIGNAL */

    o_wr_ok        = 1'b0;
    base_lo_nxt    = base_lo_r;
    base_hi_nxt    = base_hi_r;
    slots_nxt      = slots_r;
    slot_step_nxt  = slot_step_r;
    block_step_nxt = block_step_r;
    cons_nxt       = cons_r;
    run_nxt        = run_r;
    clr_nxt        = 1'b0;
    merged         = '0;
    placed         = '0;

    if (wr_here) begin
      unique case (wr_word)
        W_BASE_LO: begin
          o_wr_ok = 1'b1;
          placed  = merge(base_lo_word, i_wr_data, i_wr_strb);
          if (placement_open) begin
            base_lo_nxt = placed[31:ALIGN_W];
          end
        end
        W_BASE_HI: begin
          o_wr_ok = 1'b1;
          placed  = merge(base_hi_word, i_wr_data, i_wr_strb);
          if (placement_open) begin
            base_hi_nxt = placed[HI_W-1:0];
          end
        end
        W_SLOTS: begin
          o_wr_ok = 1'b1;
          merged  = merge(slots_word, i_wr_data, i_wr_strb);
          if (placement_open) begin
            if (merged < SLOTS_MIN) begin
              slots_nxt = (RX_RING_IDX_W + 1)'(SLOTS_MIN);
            end else if (merged > SLOTS_MAX) begin
              slots_nxt = (RX_RING_IDX_W + 1)'(SLOTS_MAX);
            end else begin
              slots_nxt = merged[RX_RING_IDX_W:0];
            end
          end
        end
        W_SLOT_STRIDE: begin
          o_wr_ok = 1'b1;
          placed  = merge(slot_stride_word, i_wr_data, i_wr_strb);
          if (placement_open) begin
            slot_step_nxt = placed[STRIDE_W-1:ALIGN_W];
          end
        end
        W_BLOCK_STRIDE: begin
          o_wr_ok = 1'b1;
          placed  = merge(block_stride_word, i_wr_data, i_wr_strb);
          if (placement_open) begin
            block_step_nxt = placed[STRIDE_W-1:ALIGN_W];
          end
        end
        W_CONS: begin
          o_wr_ok  = 1'b1;
          placed   = merge(word_t'(cons_r), i_wr_data, i_wr_strb);
          cons_nxt = placed[RX_RING_IDX_W-1:0];
        end
        W_CTRL: begin
          o_wr_ok = 1'b1;
          if (i_wr_strb[0]) begin
            run_nxt = i_wr_data[0];
            clr_nxt = i_wr_data[1] && placement_open;
          end
        end
        default: begin
        end
      endcase
    end

    if (clr_nxt) begin
      cons_nxt = '0;
    end

    // The run level drops when the ring fails, so that a later write of 1
    // reaches the DMA as a new start even if the level was high before.
    if (error_entry) begin
      run_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_lo_r    <= '0;
      base_hi_r    <= '0;
      slots_r      <= (RX_RING_IDX_W + 1)'(SLOTS_MIN);
      slot_step_r  <= '0;
      block_step_r <= '0;
      cons_r       <= '0;
      run_r        <= 1'b0;
      clr_r        <= 1'b0;
      state_r      <= RXR_STOPPED;
    end else begin
      base_lo_r    <= base_lo_nxt;
      base_hi_r    <= base_hi_nxt;
      slots_r      <= slots_nxt;
      slot_step_r  <= slot_step_nxt;
      block_step_r <= block_step_nxt;
      cons_r       <= cons_nxt;
      run_r        <= run_nxt;
      clr_r        <= clr_nxt;
      state_r      <= i_state;
    end
  end

  // READS
  always_comb begin
    o_rd_data = '0;
    o_rd_hit  = (i_rd_addr & BLOCK_MASK) == BASE;
    unique case (rd_word)
      W_BASE_LO:      o_rd_data = base_lo_word;
      W_BASE_HI:      o_rd_data = base_hi_word;
      W_SLOTS:        o_rd_data = slots_word;
      W_SLOT_STRIDE:  o_rd_data = slot_stride_word;
      W_BLOCK_STRIDE: o_rd_data = block_stride_word;
      W_PROD:         o_rd_data = word_t'(i_prod);
      W_CONS:         o_rd_data = word_t'(cons_r);
      W_CTRL:         o_rd_data = word_t'(run_r);
      W_STATUS:       o_rd_data = word_t'(i_state);
      W_ERR_SLOT:     o_rd_data = word_t'(i_err_slot);
      W_SEQ:          o_rd_data = i_seq;
      default:        o_rd_hit = 1'b0;
    endcase
    if (!o_rd_hit) begin
      o_rd_data = '0;
    end
  end

  // OUTPUTS
  assign o_cfg.base         = {base_hi_r, base_lo_r, ALIGN_W'(0)};
  assign o_cfg.slots        = slots_r;
  assign o_cfg.slot_stride  = {slot_step_r, ALIGN_W'(0)};
  assign o_cfg.block_stride = {block_step_r, ALIGN_W'(0)};
  assign o_run              = run_r;
  assign o_clr              = clr_r;
  assign o_cons             = cons_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slots_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slots_r >= (RX_RING_IDX_W + 1)'(SLOTS_MIN) && slots_r <= (RX_RING_IDX_W + 1)'(SLOTS_MAX));
  a_clear_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clr_nxt |-> placement_open);
  a_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clr |=> !o_clr);
  a_stop_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_entry |=> !o_run);
  a_placement_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !placement_open |=> $stable(o_cfg));
`endif

endmodule
