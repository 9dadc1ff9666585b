// Descriptor ring registers of the DMA build, in the ingress page of the register file.
module tba_dma_regs
  import tba_pkg::*;
  import tba_regs_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_page_wr_fire,
    input  addr_t                                 i_page_wr_addr,
    input  word_t                                 i_page_wr_data,
    input  strb_t                                 i_page_wr_strb,
    output logic                                  o_page_wr_ok,
    input  addr_t                                 i_page_rd_addr,
    output word_t                                 o_page_rd_data,
    output logic                                  o_page_rd_hit,
    output logic      [      1:0]                 o_page_irq,
    output ring_cfg_t [N_CAR-1:0]                 o_ring_cfg,
    output logic      [N_CAR-1:0]                 o_ring_en,
    output logic      [N_CAR-1:0]                 o_ring_abort,
    output logic      [N_CAR-1:0][RING_IDX_W-1:0] o_ring_tail,
    output logic      [N_CAR-1:0]                 o_ring_tail_wr,
    input  logic      [N_CAR-1:0][RING_IDX_W-1:0] i_ring_head,
    input  logic      [N_CAR-1:0][           1:0] i_ring_state
);

  // REGISTER STATE
  logic [N_CAR-1:0][31:0] ring_lo_r;  // bits [5:0] unused
  logic [N_CAR-1:0][31:0] ring_lo_nxt;
  logic [N_CAR-1:0][7:0] ring_hi_r;
  logic [N_CAR-1:0][7:0] ring_hi_nxt;
  logic [N_CAR-1:0][RING_IDX_W:0] ring_size_r;
  logic [N_CAR-1:0][RING_IDX_W:0] ring_size_nxt;
  logic [N_CAR-1:0][RING_IDX_W-1:0] ring_tail_r;
  logic [N_CAR-1:0][RING_IDX_W-1:0] ring_tail_nxt;
  logic [N_CAR-1:0] ring_en_r;
  logic [N_CAR-1:0] ring_en_nxt;
  logic [N_CAR-1:0] ring_abort_r;
  logic [N_CAR-1:0] ring_abort_nxt;
  logic [N_CAR-1:0] tail_wr_r;
  logic [N_CAR-1:0] tail_wr_nxt;
  logic [N_CAR-1:0][1:0] ring_state_r;

  // REGISTER WRITES
  always_comb begin
    word_t data;
    strb_t strb;

    data           = i_page_wr_data;
    strb           = i_page_wr_strb;
    o_page_wr_ok   = 1'b0;
    ring_lo_nxt    = ring_lo_r;
    ring_hi_nxt    = ring_hi_r;
    ring_size_nxt  = ring_size_r;
    ring_tail_nxt  = ring_tail_r;
    ring_en_nxt    = ring_en_r;
    ring_abort_nxt = '0;
    tail_wr_nxt    = '0;

    if (i_page_wr_fire) begin
      for (int unsigned c = 0; c < N_CAR; c++) begin
        if (i_page_wr_addr == ring_addr(addr_t'(c), RING_BASE_LO)) begin
          o_page_wr_ok   = 1'b1;
          ring_lo_nxt[c] = merge(ring_lo_r[c], data, strb) & 32'hFFFF_FFC0;
        end
        if (i_page_wr_addr == ring_addr(addr_t'(c), RING_BASE_HI)) begin
          o_page_wr_ok   = 1'b1;
          ring_hi_nxt[c] = 8'(merge(word_t'(ring_hi_r[c]), data, strb));
        end
        if (i_page_wr_addr == ring_addr(addr_t'(c), RING_SIZE)) begin
          o_page_wr_ok     = 1'b1;
          ring_size_nxt[c] = (RING_IDX_W + 1)'(merge(word_t'(ring_size_r[c]), data, strb));
        end
        if (i_page_wr_addr == ring_addr(addr_t'(c), RING_TAIL)) begin
          o_page_wr_ok     = 1'b1;
          ring_tail_nxt[c] = RING_IDX_W'(merge(word_t'(ring_tail_r[c]), data, strb));
          tail_wr_nxt[c]   = |strb[1:0];
        end
        if (i_page_wr_addr == ring_addr(addr_t'(c), RING_CTRL)) begin
          o_page_wr_ok = 1'b1;
          if (strb[0]) begin
            ring_en_nxt[c]    = data[0];
            ring_abort_nxt[c] = data[1];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_lo_r    <= '0;
      ring_hi_r    <= '0;
      ring_size_r  <= '0;
      ring_tail_r  <= '0;
      ring_en_r    <= '0;
      ring_abort_r <= '0;
      tail_wr_r    <= '0;
      ring_state_r <= '0;
    end else begin
      ring_lo_r    <= ring_lo_nxt;
      ring_hi_r    <= ring_hi_nxt;
      ring_size_r  <= ring_size_nxt;
      ring_tail_r  <= ring_tail_nxt;
      ring_en_r    <= ring_en_nxt;
      ring_abort_r <= ring_abort_nxt;
      tail_wr_r    <= tail_wr_nxt;
      ring_state_r <= i_ring_state;
    end
  end

  // REGISTER READS
  always_comb begin
    o_page_rd_data = '0;
    o_page_rd_hit  = 1'b0;
    for (int unsigned c = 0; c < N_CAR; c++) begin
      if (i_page_rd_addr == ring_addr(addr_t'(c), RING_BASE_LO)) begin
        o_page_rd_data = ring_lo_r[c];
        o_page_rd_hit  = 1'b1;
      end
      if (i_page_rd_addr == ring_addr(addr_t'(c), RING_BASE_HI)) begin
        o_page_rd_data = word_t'(ring_hi_r[c]);
        o_page_rd_hit  = 1'b1;
      end
      if (i_page_rd_addr == ring_addr(addr_t'(c), RING_SIZE)) begin
        o_page_rd_data = word_t'(ring_size_r[c]);
        o_page_rd_hit  = 1'b1;
      end
      if (i_page_rd_addr == ring_addr(addr_t'(c), RING_HEAD)) begin
        o_page_rd_data = word_t'(i_ring_head[c]);
        o_page_rd_hit  = 1'b1;
      end
      if (i_page_rd_addr == ring_addr(addr_t'(c), RING_TAIL)) begin
        o_page_rd_data = word_t'(ring_tail_r[c]);
        o_page_rd_hit  = 1'b1;
      end
      if (i_page_rd_addr == ring_addr(addr_t'(c), RING_CTRL)) begin
        o_page_rd_data = word_t'(ring_en_r[c]);
        o_page_rd_hit  = 1'b1;
      end
      if (i_page_rd_addr == ring_addr(addr_t'(c), RING_STATUS)) begin
        o_page_rd_data = word_t'(i_ring_state[c]);
        o_page_rd_hit  = 1'b1;
      end
    end
  end

  // RING IDLE INTERRUPTS
  for (genvar c = 0; c < N_CAR; c++) begin : g_ring_irq
    assign o_page_irq[c] = (ring_state_r[c] == RING_ABORTING) && (i_ring_state[c] == RING_IDLE);
  end

  // OUTPUTS
  assign o_ring_en      = ring_en_r;
  assign o_ring_abort   = ring_abort_r;
  assign o_ring_tail    = ring_tail_r;
  assign o_ring_tail_wr = tail_wr_r;

  for (genvar c = 0; c < N_CAR; c++) begin : g_ring_cfg
    assign o_ring_cfg[c].base = {ring_hi_r[c], ring_lo_r[c]};
    assign o_ring_cfg[c].size = ring_size_r[c];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ring_lo_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_lo_r[0][5:0] == '0 && ring_lo_r[1][5:0] == '0);
  a_ring_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_state[0] != 2'd3 && i_ring_state[1] != 2'd3);
  a_read_zero_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_page_rd_hit |-> o_page_rd_data == '0);
`endif

endmodule
