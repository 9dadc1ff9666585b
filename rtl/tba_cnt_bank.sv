// Event counters and the interrupt status, enable and line shared by the register files.
module tba_cnt_bank
  import tba_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter int unsigned N_EVENT         = 13,
    parameter int unsigned N_SOURCE        = 9,
    parameter int unsigned N_STATUS        = 17,
    parameter int unsigned COUNTER_W       = 32,
    parameter addr_t       IRQ_STATUS_ADDR = 12'h010,
    parameter addr_t       IRQ_ENABLE_ADDR = 12'h014,
    parameter addr_t       CNT_BASE_ADDR   = 12'h180
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_wr_fire,
    input  addr_t                             i_wr_addr,
    input  word_t                             i_wr_data,
    input  strb_t                             i_wr_strb,
    output logic                              o_wr_ok,
    input  addr_t                             i_rd_addr,
    output word_t                             o_rd_data,
    output logic                              o_rd_hit,
    input  logic  [N_SOURCE-1:0][N_EVENT-1:0] i_evt,
    input  logic  [N_STATUS-1:0]              i_irq_set,  // status sets of other sources
    output logic                              o_irq
);

  // CONSTANTS
  localparam int unsigned INC_W = $clog2(N_SOURCE + 1);
  localparam logic [COUNTER_W-1:0] COUNT_MAX = '1;

  // INTERRUPT STATE
  logic [N_STATUS-1:0] status_r;
  logic [N_STATUS-1:0] status_nxt;
  logic [N_STATUS-1:0] enable_r;
  logic [N_STATUS-1:0] enable_nxt;
  logic [N_STATUS-1:0] status_set;
  logic irq_r;

  // COUNTERS
  logic [N_EVENT-1:0][INC_W-1:0] inc_r;
  logic [N_EVENT-1:0] event_any_r;
  logic [N_EVENT-1:0][COUNTER_W-1:0] count_r;
  logic [N_EVENT-1:0] count_clr;

  // WRITES
  always_comb begin
    logic clear;  // write-one command bit 0, its byte strobed
    clear      = i_wr_strb[0] && i_wr_data[0];
    o_wr_ok    = 1'b0;
    status_nxt = status_r;
    enable_nxt = enable_r;
    count_clr  = '0;

    if (i_wr_fire) begin
      if (i_wr_addr == IRQ_STATUS_ADDR) begin
        o_wr_ok    = 1'b1;
        status_nxt = status_r & ~(i_wr_data[N_STATUS-1:0] & N_STATUS'(merge('0, '1, i_wr_strb)));
      end
      if (i_wr_addr == IRQ_ENABLE_ADDR) begin
        o_wr_ok    = 1'b1;
        enable_nxt = N_STATUS'(merge(word_t'(enable_r), i_wr_data, i_wr_strb));
      end
      for (int unsigned e = 0; e < N_EVENT; e++) begin
        if (i_wr_addr == CNT_BASE_ADDR + addr_t'(4 * e)) begin
          o_wr_ok      = 1'b1;
          count_clr[e] = clear;
        end
      end
    end

    // Hardware sets win over software clears
    status_nxt = status_nxt | status_set;
  end

  always_comb begin
    status_set = i_irq_set;
    status_set[N_EVENT-1:0] = i_irq_set[N_EVENT-1:0] | event_any_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      enable_r <= '0;
      irq_r    <= 1'b0;
    end else begin
      status_r <= status_nxt;
      enable_r <= enable_nxt;
      irq_r    <= |(status_r & enable_r);
    end
  end

  // COUNT PIPELINE
  // Sources are summed in one stage and accumulated in the next, so an
  // event in cycle n shows in the counter from cycle n + 2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r       <= '0;
      event_any_r <= '0;
      count_r     <= '0;
    end else begin
      for (int unsigned e = 0; e < N_EVENT; e++) begin
        logic [  INC_W-1:0] sum;
        logic               any;
        logic [COUNTER_W:0] total;
        sum = '0;
        any = 1'b0;
        for (int unsigned s = 0; s < N_SOURCE; s++) begin
          sum = sum + INC_W'(i_evt[s][e]);
          any = any | i_evt[s][e];
        end
        inc_r[e]       <= sum;
        event_any_r[e] <= any;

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

  // READS
  always_comb begin
    o_rd_data = '0;
    o_rd_hit  = 1'b0;
    if (i_rd_addr == IRQ_STATUS_ADDR) begin
      o_rd_data = word_t'(status_r);
      o_rd_hit  = 1'b1;
    end
    if (i_rd_addr == IRQ_ENABLE_ADDR) begin
      o_rd_data = word_t'(enable_r);
      o_rd_hit  = 1'b1;
    end
    for (int unsigned e = 0; e < N_EVENT; e++) begin
      if (i_rd_addr == CNT_BASE_ADDR + addr_t'(4 * e)) begin
        o_rd_data = word_t'(count_r[e]);
        o_rd_hit  = 1'b1;
      end
    end
  end

  assign o_irq = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_status_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_r |-> $past(|(status_r & enable_r)));
  a_set_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |status_set |=> (status_r & $past(
      status_set
  )) == $past(
      status_set
  ));
  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !count_clr[0] && count_r[0] == COUNT_MAX |=> count_r[0] == COUNT_MAX);
`endif

endmodule
