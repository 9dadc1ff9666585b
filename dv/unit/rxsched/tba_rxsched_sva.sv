// Job checker of the receive scheduler: queue bounds, one hand-off per pushed job in push order, PRACH order and flush drops.
module tba_rxsched_sva
  import tba_pkg::*;
  import tba_rx_pkg::*;
#(
    parameter int unsigned FLUSH_MIN = 4  // shortest flush the scheduler is given, in cycles
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // ports of the scheduler
    input logic                                   i_sym_push,
    input rx_job_t                                i_sym_job,
    input logic                                   i_prach_push,
    input rx_job_t                                i_prach_job,
    input logic                                   i_sym_tail,
    input logic                                   i_job_valid,
    input rx_job_t                                i_job,
    input logic                                   i_job_ready,
    input logic    [  $clog2(RX_SYM_QUEUE+1)-1:0] i_sym_room,
    input logic    [$clog2(RX_PRACH_QUEUE+1)-1:0] i_prach_room,
    input logic                                   i_busy,

    // inside the scheduler
    input logic                                i_load_sym,
    input logic                                i_load_prach,
    input logic                                i_out_valid,
    input logic                                i_drain,
    input logic                                i_drop,
    input logic                                i_drain_ret,
    input logic [               RX_PAGE_W-1:0] i_drain_page,
    input logic [  $clog2(RX_SYM_QUEUE+1)-1:0] i_sym_count,
    input logic [$clog2(RX_PRACH_QUEUE+1)-1:0] i_prach_count,
    input logic                                i_sym_pop,
    input logic                                i_prach_pop,
    input logic                                i_sym_head,
    input logic                                i_prach_head,
    input logic                                i_drain_offer,
    input logic [       $clog2(PAGES_PER_SYM):0] i_drain_idx,
    input logic [       $clog2(PAGES_PER_SYM):0] i_drain_pages
);

  localparam int unsigned PTR_W = 5;
  localparam int unsigned SYM_CNT_W = $clog2(RX_SYM_QUEUE + 1);
  localparam int unsigned PRACH_CNT_W = $clog2(RX_PRACH_QUEUE + 1);

  // MODEL
  logic    [PTR_W:0] sym_live;
  logic    [PTR_W:0] prach_live;
  logic    [PTR_W:0] sym_wait;
  logic    [PTR_W:0] prach_wait;
  logic    [PTR_W:0] sym_wait_d;
  logic    [PTR_W:0] prach_wait_d;
  logic              out_held;
  logic              out_prach;
  rx_job_t           out_job;
  logic              out_doomed;
  logic    [    4:0] drain_cnt;
  logic    [    4:0] out_pages;
  logic              doomed_any;
  logic              hand;

  assign hand = i_job_valid && i_job_ready;

  tba_rxsched_model #(
      .PTR_W(PTR_W)
  ) u_model (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_sym_push    (i_sym_push),
      .i_sym_job     (i_sym_job),
      .i_prach_push  (i_prach_push),
      .i_prach_job   (i_prach_job),
      .i_load_sym    (i_load_sym),
      .i_load_prach  (i_load_prach),
      .i_drop        (i_drop),
      .i_drain_ret   (i_drain_ret),
      .i_hand        (hand),
      .o_sym_live    (sym_live),
      .o_prach_live  (prach_live),
      .o_sym_wait    (sym_wait),
      .o_prach_wait  (prach_wait),
      .o_sym_wait_d  (sym_wait_d),
      .o_prach_wait_d(prach_wait_d),
      .o_out_held    (out_held),
      .o_out_prach   (out_prach),
      .o_out_job     (out_job),
      .o_out_doomed  (out_doomed),
      .o_drain_cnt   (drain_cnt),
      .o_out_pages   (out_pages),
      .o_doomed_any  (doomed_any),
      .o_fresh_any   ()
  );

  // FLUSH SIDE
  // The timer holds a flush for at least RX_FLUSH_DRAIN cycles and ends it
  // only after a cycle in which the scheduler was idle.
  a_env_flush_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_flush) |-> i_flush [* FLUSH_MIN])
  else $error("tba_rxsched: flush shorter than %0d cycles", FLUSH_MIN);

  a_env_flush_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_flush) |-> $past(!i_busy))
  else $error("tba_rxsched: flush ended while the scheduler was busy");

  // JOB KINDS OF THE UNITS
  a_env_sym_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_push |-> !i_sym_job.prach)
  else $error("tba_rxsched: symbol job pushed with the PRACH flag");

  a_env_prach_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prach_push |-> i_prach_job.prach)
  else $error("tba_rxsched: PRACH job pushed without the PRACH flag");

  // QUEUE BOUNDS
  a_sym_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(i_sym_count) <= RX_SYM_QUEUE) && (32'(i_sym_count) == 32'(sym_wait))
    && (!i_sym_push || (32'(i_sym_count) < RX_SYM_QUEUE) || i_sym_pop))
  else $error("tba_rxsched: symbol queue holds %0d, %0d expected", $sampled(i_sym_count),
              $sampled(sym_wait));

  a_prach_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(i_prach_count) <= RX_PRACH_QUEUE) && (32'(i_prach_count) == 32'(prach_wait))
    && (!i_prach_push || (32'(i_prach_count) < RX_PRACH_QUEUE) || i_prach_pop))
  else $error("tba_rxsched: PRACH queue holds %0d, %0d expected", $sampled(i_prach_count),
              $sampled(prach_wait));

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(i_sym_room) == RX_SYM_QUEUE - 32'(sym_wait_d))
    && (32'(i_prach_room) == RX_PRACH_QUEUE - 32'(prach_wait_d)))
  else
    $error(
        "tba_rxsched: free entries %0d and %0d against %0d and %0d queued",
        $sampled(i_sym_room),
        $sampled(i_prach_room),
        $sampled(sym_wait_d),
        $sampled(prach_wait_d)
    );

  a_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(sym_live) <= RX_SYM_QUEUE + 1) && (32'(prach_live) <= RX_PRACH_QUEUE + 1))
  else $error("tba_rxsched: %0d symbol and %0d PRACH jobs held", $sampled(sym_live),
              $sampled(prach_live));

  // ONE HAND-OFF PER PUSHED JOB, IN PUSH ORDER
  a_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_load_sym && i_load_prach) && (!i_load_sym || (sym_wait != '0))
    && (!i_load_prach || (prach_wait != '0)))
  else $error("tba_rxsched: output register loaded with no job waiting");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid == out_held)
  else $error("tba_rxsched: output register valid %0d, model %0d", $sampled(i_out_valid),
              $sampled(out_held));

  a_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> (out_held && (i_job == out_job) && (i_job.prach == out_prach)))
  else
    $error(
        "tba_rxsched: offered job stream %0d tag %0d.%0d.%0d is not the next of its kind",
        $sampled(i_job.stream),
        $sampled(i_job.sfn),
        $sampled(i_job.subframe),
        $sampled(i_job.symbol)
    );

  a_hand_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hand |-> !out_doomed)
  else $error("tba_rxsched: job handed to the FFT after a flush took it");

  // PRACH ORDER
  a_prach_behind_sym :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_prach && !i_drain) |-> (sym_wait == '0))
  else $error("tba_rxsched: PRACH job started with %0d symbol jobs waiting", $sampled(sym_wait));

  a_prach_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_load_prach && !i_drain) |-> !i_sym_tail)
  else $error("tba_rxsched: PRACH job started in a window's tail");

  // FLUSH
  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_flush) |-> !i_job_valid)
  else $error("tba_rxsched: job offered in a flush");

  a_drain_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drain_ret |-> (out_held && out_doomed && (drain_cnt < out_pages)
                     && (i_drain_page == out_job.pages[drain_cnt[2:0]])))
  else
    $error(
        "tba_rxsched: drain returned page %0d as return %0d of a job with %0d pages",
        $sampled(i_drain_page),
        $sampled(drain_cnt),
        $sampled(out_pages)
    );

  a_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop |-> (out_held && out_doomed && ((drain_cnt + 5'(i_drain_ret)) == out_pages)))
  else
    $error(
        "tba_rxsched: job dropped after %0d of its %0d pages, or not flushed",
        $sampled(drain_cnt),
        $sampled(out_pages)
    );

  a_flush_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_flush && !i_drain) |-> !doomed_any)
  else $error("tba_rxsched: a flushed job is still held after the drain");

  // DRAIN BOUND
  // Work left in a drain, in cycles: one per page still to return, one more
  // per queued job for its load, one per queue whose head is being fetched
  // and one for the idle flag. Cycles in which other returns or frees hold
  // off the drain's return are left out of its run.
  localparam int unsigned SYM_COST = PAGES_PER_SYM + 1;
  localparam int unsigned PRACH_COST = PRACH_PAGES + 1;
  localparam int unsigned DRAIN_MAX = 2 + PAGES_PER_SYM + RX_SYM_QUEUE * SYM_COST +
      RX_PRACH_QUEUE * PRACH_COST + 3;

  logic        stall;
  logic        stall_d;
  logic        flush_d;
  logic        drain_start;
  logic        drain_done;
  logic        drain_wait;
  logic        drain_wait_r;
  int unsigned drain_age;
  int unsigned drain_age_r;
  int unsigned drain_run;
  int unsigned drain_run_r;
  int unsigned out_work;
  int unsigned drain_work;
  int unsigned drain_work_r;

  assign stall = i_drain_offer && !i_drain_ret;
  assign drain_start = i_flush && !flush_d;
  assign drain_done = !i_busy && !i_out_valid && (i_sym_count == '0) && (i_prach_count == '0);
  assign drain_wait = drain_start || drain_wait_r;
  assign drain_age = drain_start ? 0 : drain_age_r;
  assign drain_run = drain_start ? 0 : drain_run_r;

  always_comb begin
    if (!i_out_valid) begin
      out_work = 0;
    end else if (i_drain_idx >= i_drain_pages) begin
      out_work = 1;
    end else begin
      out_work = 32'(i_drain_pages - i_drain_idx);
    end
    drain_work = out_work + 32'(i_sym_count) * SYM_COST + 32'(i_prach_count) * PRACH_COST +
        32'((i_sym_count != '0) && !i_sym_head) + 32'((i_prach_count != '0) && !i_prach_head) + 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_d      <= 1'b0;
      flush_d      <= 1'b0;
      drain_wait_r <= 1'b0;
      drain_age_r  <= 0;
      drain_run_r  <= 0;
      drain_work_r <= 0;
    end else begin
      stall_d      <= stall;
      flush_d      <= i_flush;
      drain_wait_r <= drain_wait && !drain_done;
      drain_age_r  <= (drain_wait && !drain_done) ? drain_age + 1 : 0;
      drain_run_r  <= (drain_wait && !drain_done) ? drain_run + 32'(!stall) : 0;
      drain_work_r <= drain_work;
    end
  end

  a_drain_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drain_wait && !drain_done) |-> (drain_run < DRAIN_MAX))
  else
    $error(
        "tba_rxsched: drain not over after %0d cycles, %0d of them not held off",
        $sampled(drain_age),
        $sampled(drain_run)
    );

  a_drain_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drain_wait && !drain_done && (drain_age == 2)) |-> (drain_work <= DRAIN_MAX - 2))
  else $error("tba_rxsched: drain holds %0d cycles of work", $sampled(drain_work));

  a_drain_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drain_wait && !drain_done && (drain_age > 2))
    |-> (stall_d ? (drain_work <= drain_work_r) : (drain_work < drain_work_r)))
  else
    $error(
        "tba_rxsched: drain cycle %0d left its work at %0d",
        $sampled(drain_age),
        $sampled(drain_work)
    );

  // COVER
  c_sym_hand :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hand && !i_job.prach);

  c_prach_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_sym && !i_drain && (prach_wait != '0));

  c_flush_work :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop && (out_pages != '0) && ((sym_live + prach_live) > 2));

  c_drain_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drain_wait && stall && stall_d);

endmodule
