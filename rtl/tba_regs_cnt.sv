// Event counters, interrupt status and the interrupt line of the register file.
module tba_regs_cnt
  import tba_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter int unsigned COUNTER_W = 32
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_wr_fire,
    input  addr_t                      i_wr_addr,
    input  word_t                      i_wr_data,
    input  strb_t                      i_wr_strb,
    output logic                       o_wr_ok,
    input  addr_t                      i_rd_addr,
    output word_t                      o_rd_data,
    output logic                       o_rd_hit,
    input  logic                       i_commit,
    input  logic                       i_locked,
    input  logic  [    N_CAR-1:0][1:0] i_ring_state,
    input  evt_t  [N_EVT_SRC-1:0]      i_evt,
    output logic                       o_irq
);

  // CONSTANTS
  localparam int unsigned INC_W = $clog2(N_EVT_SRC + 1);
  localparam logic [COUNTER_W-1:0] COUNT_MAX = '1;

  // INTERRUPT STATE
  logic [N_IRQ-1:0] irq_status_r;
  logic [N_IRQ-1:0] irq_status_nxt;
  logic [N_IRQ-1:0] irq_enable_r;
  logic [N_IRQ-1:0] irq_enable_nxt;
  logic [N_IRQ-1:0] irq_set;
  logic irq_r;
  logic locked_r;
  logic [N_CAR-1:0][1:0] ring_state_r;

  // EVENT COUNTERS
  logic [N_EVT-1:0][INC_W-1:0] inc_r;
  logic [N_EVT-1:0] evt_any_r;
  logic [N_EVT-1:0][COUNTER_W-1:0] count_r;
  logic [N_EVT-1:0] count_clr;

  // REGISTER WRITES
  always_comb begin
    logic cmd;  // write-one command bit 0, its byte strobed
    cmd            = i_wr_strb[0] && i_wr_data[0];
    o_wr_ok        = 1'b0;
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    count_clr      = '0;

    if (i_wr_fire) begin
      if (i_wr_addr == REG_IRQ_STATUS) begin
        o_wr_ok = 1'b1;
        irq_status_nxt = irq_status_r & ~(i_wr_data[N_IRQ-1:0] & N_IRQ'(merge('0, '1, i_wr_strb)));
      end
      if (i_wr_addr == REG_IRQ_ENABLE) begin
        o_wr_ok        = 1'b1;
        irq_enable_nxt = N_IRQ'(merge(word_t'(irq_enable_r), i_wr_data, i_wr_strb));
      end
      for (int unsigned e = 0; e < N_EVT; e++) begin
        if (i_wr_addr == REG_CNT_BASE + addr_t'(4 * e)) begin
          o_wr_ok      = 1'b1;
          count_clr[e] = cmd;
        end
      end
    end

    // Hardware sets win over software clears
    irq_status_nxt = irq_status_nxt | irq_set;
  end

  // INTERRUPT SOURCES
  always_comb begin
    irq_set                 = '0;
    irq_set[N_EVT-1:0]      = evt_any_r;
    irq_set[IRQ_COMMIT]     = i_commit;
    irq_set[IRQ_LOCKED]     = i_locked && !locked_r;
    irq_set[IRQ_RING0_IDLE] = (ring_state_r[0] == RING_ABORTING) && (i_ring_state[0] == RING_IDLE);
    irq_set[IRQ_RING1_IDLE] = (ring_state_r[1] == RING_ABORTING) && (i_ring_state[1] == RING_IDLE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
      ring_state_r <= '0;
      locked_r     <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_r & irq_enable_r);
      ring_state_r <= i_ring_state;
      locked_r     <= i_locked;
    end
  end

  // EVENT COUNTERS
  // Sources are summed in one stage and accumulated in the next, so an
  // event in cycle n shows in the counter from cycle n + 2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r     <= '0;
      evt_any_r <= '0;
      count_r   <= '0;
    end else begin
      for (int unsigned e = 0; e < N_EVT; e++) begin
        logic [  INC_W-1:0] sum;
        logic               any;
        logic [COUNTER_W:0] total;
        sum = '0;
        any = 1'b0;
        for (int unsigned s = 0; s < N_EVT_SRC; s++) begin
          sum = sum + INC_W'(i_evt[s][e]);
          any = any | i_evt[s][e];
        end
        inc_r[e]     <= sum;
        evt_any_r[e] <= any;

        total = {1'b0, count_r[e]} + (COUNTER_W + 1)'(inc_r[e]);
        if (count_clr[e]) begin
          count_r[e] <= COUNTER_W'(inc_r[e]);
        end else if (total[COUNTER_W]) begin
          count_r[e] <= COUNT_MAX;
        end else begin
          count_r[e] <= total[COUNTER_W-1:0];
        end
      end
    end
  end

  // READ GROUP
  always_comb begin
    o_rd_data = '0;
    o_rd_hit  = 1'b0;
    if (i_rd_addr == REG_IRQ_STATUS) begin
      o_rd_data = word_t'(irq_status_r);
      o_rd_hit  = 1'b1;
    end
    if (i_rd_addr == REG_IRQ_ENABLE) begin
      o_rd_data = word_t'(irq_enable_r);
      o_rd_hit  = 1'b1;
    end
    for (int unsigned e = 0; e < N_EVT; e++) begin
      if (i_rd_addr == REG_CNT_BASE + addr_t'(4 * e)) begin
        o_rd_data = word_t'(count_r[e]);
        o_rd_hit  = 1'b1;
      end
    end
  end

  assign o_irq = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_status_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_r |-> $past(
      |(irq_status_r & irq_enable_r)
  ));
  a_set_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |irq_set |=> (irq_status_r & $past(
      irq_set
  )) == $past(
      irq_set
  ));
  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !count_clr[0] && count_r[0] == COUNT_MAX |=> count_r[0] == COUNT_MAX);
`endif

endmodule
