// Event counters, interrupt status and the interrupt line of the register file.
module tba_regs_cnt
  import tba_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter int unsigned COUNTER_W = 32
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr_fire,
    input  addr_t                 i_wr_addr,
    input  word_t                 i_wr_data,
    input  strb_t                 i_wr_strb,
    output logic                  o_wr_ok,
    input  addr_t                 i_rd_addr,
    output word_t                 o_rd_data,
    output logic                  o_rd_hit,
    input  logic                  i_commit,
    input  logic                  i_locked,
    input  logic  [          1:0] i_page_irq,
    input  evt_t  [N_EVT_SRC-1:0] i_evt,
    output logic                  o_irq
);

  // INTERRUPT SOURCES
  logic [N_IRQ-1:0] irq_set;
  logic locked_r;

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_COMMIT]     = i_commit;
    irq_set[IRQ_LOCKED]     = i_locked && !locked_r;
    irq_set[IRQ_RING0_IDLE] = i_page_irq[0];
    irq_set[IRQ_RING1_IDLE] = i_page_irq[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
    end else begin
      locked_r <= i_locked;
    end
  end

  // COUNTERS AND STATUS
  tba_cnt_bank #(
      .N_EVENT        (N_EVT),
      .N_SOURCE       (N_EVT_SRC),
      .N_STATUS       (N_IRQ),
      .COUNTER_W      (COUNTER_W),
      .IRQ_STATUS_ADDR(REG_IRQ_STATUS),
      .IRQ_ENABLE_ADDR(REG_IRQ_ENABLE),
      .CNT_BASE_ADDR  (REG_CNT_BASE)
  ) u_bank (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_fire(i_wr_fire),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data),
      .i_wr_strb(i_wr_strb),
      .o_wr_ok  (o_wr_ok),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data),
      .o_rd_hit (o_rd_hit),
      .i_evt    (i_evt),
      .i_irq_set(irq_set),
      .o_irq    (o_irq)
  );

endmodule
