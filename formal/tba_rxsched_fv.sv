// Formal harness of the receive scheduler: queue bounds, one hand-off per admitted job in push order, PRACH order and flush drops.
module tba_rxsched_fv
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_flush,
    input logic                    i_sym_job_valid,
    input rx_job_t                 i_sym_job,
    input logic                    i_prach_job_valid,
    input rx_job_t                 i_prach_job,
    input logic                    i_sym_tail,
    input logic                    i_job_ready,
    input logic                    i_win_take,
    input logic                    i_prach_take,
    input logic                    i_fft_ret_valid,
    input logic    [RX_PAGE_W-1:0] i_fft_ret_page,
    input logic                    i_win_ret_valid,
    input logic    [RX_PAGE_W-1:0] i_win_ret_page,
    input logic                    i_prach_ret_valid,
    input logic    [RX_PAGE_W-1:0] i_prach_ret_page,
    input logic                    i_free_valid,
    input logic    [RX_PAGE_W-1:0] i_free_page,
    input logic                    i_sym_admit,        // a record admitted by the window unit
    input logic    [          1:0] i_prach_admit       // repetitions admitted by the PRACH unit
);

  localparam int unsigned FLUSH_MIN = 4;
  localparam int unsigned PTR_W = 5;
  localparam int unsigned SYM_CNT_W = $clog2(RX_SYM_QUEUE + 1);
  localparam int unsigned PRACH_CNT_W = $clog2(RX_PRACH_QUEUE + 1);
  localparam int unsigned CREDIT_W = 7;

  // Fields compared: the two that steer the scheduler, the stream, two SFN
  // bits and one bit of each page. The rest are only carried.
  function automatic rx_job_t keep_mask();
    rx_job_t mask;
    mask        = '0;
    mask.prach  = 1'b1;
    mask.lost   = 1'b1;
    mask.stream = '1;
    mask.sfn    = 10'h003;
    for (int slot = 0; slot < PAGES_PER_SYM; slot++) begin
      mask.pages[slot] = RX_PAGE_W'(1);
    end
    return mask;
  endfunction

  localparam rx_job_t KEEP = keep_mask();
  localparam logic [RX_PAGE_W-1:0] PAGE_KEEP = RX_PAGE_W'(1);

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end

  // DESIGN
  logic                      job_valid;
  rx_job_t                   job;
  logic                      page_ready;
  logic    [  RX_PAGE_W-1:0] page;
  logic                      fft_ret_ready;
  logic                      win_ret_ready;
  logic                      prach_ret_ready;
  logic    [  SYM_CNT_W-1:0] sym_room;
  logic    [PRACH_CNT_W-1:0] prach_room;
  logic    [    RX_PAGE_W:0] free_cnt;
  logic    [    RX_PAGE_W:0] free_min;
  logic                      busy;

  tba_rxsched u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_flush          (i_flush),
      .i_sym_job_valid  (i_sym_job_valid),
      .i_sym_job        (i_sym_job),
      .i_prach_job_valid(i_prach_job_valid),
      .i_prach_job      (i_prach_job),
      .i_sym_tail       (i_sym_tail),
      .o_job_valid      (job_valid),
      .o_job            (job),
      .i_job_ready      (i_job_ready),
      .i_win_take       (i_win_take),
      .i_prach_take     (i_prach_take),
      .o_page_ready     (page_ready),
      .o_page           (page),
      .i_fft_ret_valid  (i_fft_ret_valid),
      .i_fft_ret_page   (i_fft_ret_page),
      .o_fft_ret_ready  (fft_ret_ready),
      .i_win_ret_valid  (i_win_ret_valid),
      .i_win_ret_page   (i_win_ret_page),
      .o_win_ret_ready  (win_ret_ready),
      .i_prach_ret_valid(i_prach_ret_valid),
      .i_prach_ret_page (i_prach_ret_page),
      .o_prach_ret_ready(prach_ret_ready),
      .i_free_valid     (i_free_valid),
      .i_free_page      (i_free_page),
      .o_sym_room       (sym_room),
      .o_prach_room     (prach_room),
      .o_free_cnt       (free_cnt),
      .o_free_min       (free_min),
      .o_busy           (busy)
  );

  // MODEL
  logic              hand;
  logic              load_sym;
  logic              load_prach;
  logic              drain;
  logic              drop;
  logic              drain_ret;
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
  logic              fresh_any;

  assign hand       = job_valid && i_job_ready;
  assign load_sym   = u_dut.load_sym;
  assign load_prach = u_dut.load_prach;
  assign drain      = u_dut.drain_r;
  assign drop       = u_dut.drain_last;
  assign drain_ret  = u_dut.drain_ret_valid && u_dut.drain_ret_ready;

  tba_rxsched_model #(
      .PTR_W(PTR_W)
  ) u_model (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_flush       (i_flush),
      .i_sym_push    (i_sym_job_valid),
      .i_sym_job     (i_sym_job),
      .i_prach_push  (i_prach_job_valid),
      .i_prach_job   (i_prach_job),
      .i_load_sym    (load_sym),
      .i_load_prach  (load_prach),
      .i_drop        (drop),
      .i_drain_ret   (drain_ret),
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
      .o_fresh_any   (fresh_any)
  );

  // UNIT PROMISES
  // Each unit promises entries for the four jobs of a record (PRACH: of one
  // or two repetitions) only when the free entries less its open promises
  // leave room, and gives a promise back in the cycle after the push. The
  // units see the flush a cycle late and then drop every promise but that of
  // a push in that cycle.
  logic                flush_d_r;
  logic [         2:0] flush_len_r;
  logic                busy_d_r;
  logic                sym_pushed_r;
  logic                prach_pushed_r;
  logic [CREDIT_W-1:0] sym_promised_r;
  logic [CREDIT_W-1:0] prach_promised_r;
  logic [CREDIT_W-1:0] sym_admit;
  logic [CREDIT_W-1:0] prach_admit;

  assign sym_admit   = i_sym_admit ? CREDIT_W'(N_ANT) : '0;
  assign prach_admit = CREDIT_W'(i_prach_admit) * CREDIT_W'(N_ANT);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      flush_d_r        <= 1'b0;
      flush_len_r      <= '0;
      busy_d_r         <= 1'b0;
      sym_pushed_r     <= 1'b0;
      prach_pushed_r   <= 1'b0;
      sym_promised_r   <= '0;
      prach_promised_r <= '0;
    end else begin
      flush_d_r      <= i_flush;
      flush_len_r    <= !i_flush ? '0 : ((flush_len_r == 3'd7) ? flush_len_r : flush_len_r + 1'b1);
      busy_d_r       <= busy;
      sym_pushed_r   <= i_sym_job_valid;
      prach_pushed_r <= i_prach_job_valid;
      if (flush_d_r) begin
        sym_promised_r   <= CREDIT_W'(i_sym_job_valid);
        prach_promised_r <= CREDIT_W'(i_prach_job_valid);
      end else begin
        sym_promised_r   <= sym_promised_r - CREDIT_W'(sym_pushed_r) + sym_admit;
        prach_promised_r <= prach_promised_r - CREDIT_W'(prach_pushed_r) + prach_admit;
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (rst_n) begin
      // window and PRACH units: admission against the free entries, a push per promise
      if (i_sym_admit) assume (!flush_d_r && (CREDIT_W'(sym_room) >= sym_promised_r + sym_admit));
      if (i_prach_admit != '0) begin
        assume (!flush_d_r && (i_prach_admit <= 2'd2) &&
                (CREDIT_W'(prach_room) >= prach_promised_r + prach_admit));
      end
      if (i_sym_job_valid) assume (sym_promised_r > CREDIT_W'(sym_pushed_r));
      if (i_prach_job_valid) assume (prach_promised_r > CREDIT_W'(prach_pushed_r));
      if (i_sym_job_valid) assume (!i_sym_job.prach);
      if (i_prach_job_valid) assume (i_prach_job.prach);

      // timer: a flush lasts FLUSH_MIN cycles or more and ends after an idle cycle
      if ((flush_len_r != '0) && (flush_len_r < 3'(FLUSH_MIN))) assume (i_flush);
      if (flush_d_r && !i_flush) assume (!busy_d_r);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // queue bounds
      p_sym_queue :
      assert ((u_dut.sym_count <= SYM_CNT_W'(RX_SYM_QUEUE)) &&
              ((PTR_W + 1)'(u_dut.sym_count) == sym_wait) &&
              (!i_sym_job_valid || (u_dut.sym_count < SYM_CNT_W'(RX_SYM_QUEUE)) || u_dut.sym_pop));
      p_prach_queue :
      assert ((u_dut.prach_count <= PRACH_CNT_W'(RX_PRACH_QUEUE)) &&
              ((PTR_W + 1)'(u_dut.prach_count) == prach_wait) &&
              (!i_prach_job_valid || (u_dut.prach_count < PRACH_CNT_W'(RX_PRACH_QUEUE)) ||
               u_dut.prach_pop));
      p_room :
      assert (((PTR_W + 1)'(sym_room) == (PTR_W + 1)'(RX_SYM_QUEUE) - sym_wait_d) &&
              ((PTR_W + 1)'(prach_room) == (PTR_W + 1)'(RX_PRACH_QUEUE) - prach_wait_d));
      p_live :
      assert ((sym_live <= (PTR_W + 1)'(RX_SYM_QUEUE + 1)) &&
              (prach_live <= (PTR_W + 1)'(RX_PRACH_QUEUE + 1)));

      // one hand-off per pushed job, in push order
      p_load :
      assert (!(load_sym && load_prach) && (!load_sym || (sym_wait != '0)) &&
              (!load_prach || (prach_wait != '0)));
      p_out_held : assert (u_dut.out_valid_r == out_held);
      if (job_valid)
        p_job : assert (out_held && (((job ^ out_job) & KEEP) == '0) && (job.prach == out_prach));
      if (hand) p_hand_fresh : assert (!out_doomed);

      // PRACH order
      if (load_prach && !drain) begin
        p_prach_behind_sym : assert (sym_wait == '0);
        p_prach_tail : assert (!i_sym_tail);
      end

      // flush
      if (flush_d_r) p_flush_quiet : assert (!job_valid);
      if (drain_ret) begin
        p_drain_page :
        assert (out_held && out_doomed && (drain_cnt < out_pages) &&
                (((u_dut.drain_ret_page ^ out_job.pages[drain_cnt[2:0]]) & PAGE_KEEP) == '0));
      end
      if (drop) begin
        p_drop : assert (out_held && out_doomed && ((drain_cnt + 5'(drain_ret)) == out_pages));
      end
      if (!i_flush && !drain) p_flush_clean : assert (!doomed_any);
    end
  end

  // INDUCTION LEMMAS
  logic busy_exp_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_exp_r <= 1'b0;
    end else begin
      busy_exp_r <= u_dut.out_valid_r || (u_dut.sym_count != '0) || (u_dut.prach_count != '0) ||
          i_sym_job_valid || i_prach_job_valid;
    end
  end

  // They tie each queue's register file, read register and pointers to the
  // model's jobs, the output register to the model's oldest job, and the
  // promises to the queue fill.
  always_comb begin
    if (rst_n) begin
      h_sym_ptr :
      assert ((u_dut.u_sym_queue.stored_r <= 5'd16) &&
              (4'(u_dut.u_sym_queue.wr_ptr_r - u_dut.u_sym_queue.rd_ptr_r) ==
               4'(u_dut.u_sym_queue.stored_r)) &&
              (PTR_W'(u_model.sym_ld_r + PTR_W'(u_dut.u_sym_queue.head_valid_r) +
                      PTR_W'(u_dut.u_sym_queue.stored_r)) == u_model.sym_wr_r));
      h_prach_ptr :
      assert ((u_dut.u_prach_queue.stored_r <= 5'd16) &&
              (4'(u_dut.u_prach_queue.wr_ptr_r - u_dut.u_prach_queue.rd_ptr_r) ==
               4'(u_dut.u_prach_queue.stored_r)) &&
              (PTR_W'(u_model.prach_ld_r + PTR_W'(u_dut.u_prach_queue.head_valid_r) +
                      PTR_W'(u_dut.u_prach_queue.stored_r)) == u_model.prach_wr_r));
      if (u_dut.u_sym_queue.head_valid_r) begin
        h_sym_head :
        assert (((u_dut.u_sym_queue.o_data ^ u_model.sym_q_r[u_model.sym_ld_r]) & KEEP) == '0);
      end
      if (u_dut.u_prach_queue.head_valid_r) begin
        h_prach_head :
        assert (((u_dut.u_prach_queue.o_data ^ u_model.prach_q_r[u_model.prach_ld_r]) & KEEP) == '0);
      end
      h_model_out :
      assert ((PTR_W'(u_model.sym_ld_r - u_model.sym_rd_r) == PTR_W'(out_held && !out_prach)) &&
              (PTR_W'(u_model.prach_ld_r - u_model.prach_rd_r) == PTR_W'(out_held && out_prach)));
      if (u_dut.out_valid_r) h_out_job : assert (((u_dut.out_job_r ^ out_job) & KEEP) == '0);
      h_drain_idx : assert (u_dut.drain_idx_r == 4'(drain_cnt));
      if (u_dut.out_valid_r && !drain) h_out_fresh : assert (!out_doomed && (drain_cnt == '0));
      if (u_dut.out_valid_r && drain)
        h_out_doomed : assert (out_doomed && (drain_cnt <= out_pages));
      if (!u_dut.out_valid_r) h_out_idle : assert (drain_cnt == '0);

      // promises against the queue fill
      h_sym_credit :
      assert ((sym_promised_r >= CREDIT_W'(sym_pushed_r)) &&
              (sym_promised_r <= CREDIT_W'(RX_SYM_QUEUE)) && (sym_wait_d <= (PTR_W + 1)'(RX_SYM_QUEUE)) &&
              (CREDIT_W'(sym_wait) + sym_promised_r - CREDIT_W'(sym_pushed_r) <=
               CREDIT_W'(RX_SYM_QUEUE)) &&
              (sym_wait <= sym_wait_d + (PTR_W + 1)'(sym_pushed_r)));
      h_prach_credit :
      assert ((prach_promised_r >= CREDIT_W'(prach_pushed_r)) &&
              (prach_promised_r <= CREDIT_W'(RX_PRACH_QUEUE)) &&
              (prach_wait_d <= (PTR_W + 1)'(RX_PRACH_QUEUE)) &&
              (CREDIT_W'(prach_wait) + prach_promised_r - CREDIT_W'(prach_pushed_r) <=
               CREDIT_W'(RX_PRACH_QUEUE)) &&
              (prach_wait <= prach_wait_d + (PTR_W + 1)'(prach_pushed_r)));
      // flushed jobs, the drain and the idle flag
      h_doom : assert ((u_model.sym_doom_r <= sym_live) && (u_model.prach_doom_r <= prach_live));
      if (drain) h_drain_doomed : assert (!fresh_any);
      if (drain) begin
        h_drain_end : assert (flush_d_r && (i_flush || ((sym_live == '0) && (prach_live == '0))));
      end
      h_busy : assert (busy == busy_exp_r);
      if (flush_len_r >= 3'd2) begin
        h_flush_quiet_units :
        assert ((sym_promised_r == CREDIT_W'(sym_pushed_r)) &&
                (prach_promised_r == CREDIT_W'(prach_pushed_r)));
      end
    end
  end

  for (genvar a = 0; a < RX_SYM_QUEUE; a++) begin : g_lem_sym
    logic [3:0] offset;

    assign offset = 4'(a) - u_dut.u_sym_queue.rd_ptr_r;

    always_comb begin
      if (rst_n && (5'(offset) < u_dut.u_sym_queue.stored_r)) begin
        h_sym_entry :
        assert (((u_dut.u_sym_queue.u_store.mem_r[a] ^
                  u_model.sym_q_r[PTR_W'(u_model.sym_ld_r + PTR_W'(u_dut.u_sym_queue.head_valid_r) +
                                         PTR_W'(offset))]) & KEEP) == '0);
      end
    end
  end

  for (genvar a = 0; a < RX_PRACH_QUEUE; a++) begin : g_lem_prach
    logic [3:0] offset;

    assign offset = 4'(a) - u_dut.u_prach_queue.rd_ptr_r;

    always_comb begin
      if (rst_n && (5'(offset) < u_dut.u_prach_queue.stored_r)) begin
        h_prach_entry :
        assert (((u_dut.u_prach_queue.u_store.mem_r[a] ^
                  u_model.prach_q_r[PTR_W'(u_model.prach_ld_r +
                                           PTR_W'(u_dut.u_prach_queue.head_valid_r) +
                                           PTR_W'(offset))]) & KEEP) == '0);
      end
    end
  end

  for (genvar e = 0; e < (1 << PTR_W); e++) begin : g_lem_kind
    always_comb begin
      if (rst_n && (PTR_W'(PTR_W'(e) - u_model.sym_rd_r) < PTR_W'(u_model.sym_wr_r - u_model.sym_rd_r))) begin
        h_sym_kind : assert (!u_model.sym_q_r[e].prach);
      end
      if (rst_n &&
          (PTR_W'(PTR_W'(e) - u_model.prach_rd_r) < PTR_W'(u_model.prach_wr_r - u_model.prach_rd_r))) begin
        h_prach_kind : assert (u_model.prach_q_r[e].prach);
      end
    end
  end

  // DRAIN BOUND
  // The drain's page returns come last at the allocator, so other returns
  // and the packer's frees can hold them off. Nothing is assumed of that:
  // the drain's run counts only the cycles that were not held off. The work
  // left is counted in cycles: one per page still to return, one more per
  // queued job for its load, one per queue whose head is still being fetched
  // and one for the idle flag. With both queues full and a symbol job in the
  // output register two cycles after the flush starts, this gives DRAIN_MAX.
  localparam int unsigned SYM_COST = PAGES_PER_SYM + 1;
  localparam int unsigned PRACH_COST = PRACH_PAGES + 1;
  localparam int unsigned DRAIN_MAX = 2 + PAGES_PER_SYM + RX_SYM_QUEUE * SYM_COST +
      RX_PRACH_QUEUE * PRACH_COST + 3;
  localparam int unsigned WORK_W = 12;

  logic              stall;
  logic              stall_d_r;
  logic              drain_start;
  logic              drain_done;
  logic              drain_wait;
  logic              drain_wait_r;
  logic [       2:0] drain_age;  // cycles since the flush start, up to 7
  logic [       2:0] drain_age_r;
  logic [WORK_W-1:0] drain_run;  // cycles since the flush start that were not held off
  logic [WORK_W-1:0] drain_run_r;
  logic [WORK_W-1:0] out_work;
  logic [WORK_W-1:0] drain_work;
  logic [WORK_W-1:0] drain_work_r;

  assign stall = u_dut.drain_ret_valid && !u_dut.drain_ret_ready;
  assign drain_start = i_flush && !flush_d_r;
  assign drain_done = !busy && !u_dut.out_valid_r && (u_dut.sym_count == '0) &&
      (u_dut.prach_count == '0);
  assign drain_wait = drain_start || drain_wait_r;
  assign drain_age = drain_start ? '0 : drain_age_r;
  assign drain_run = drain_start ? '0 : drain_run_r;

  always_comb begin
    if (!u_dut.out_valid_r) begin
      out_work = '0;
    end else if (u_dut.drain_idx_r >= u_dut.drain_pages) begin
      out_work = WORK_W'(1);
    end else begin
      out_work = WORK_W'(u_dut.drain_pages - u_dut.drain_idx_r);
    end
  end

  assign drain_work = out_work + WORK_W'(u_dut.sym_count) * WORK_W'(SYM_COST) +
      WORK_W'(u_dut.prach_count) * WORK_W'(PRACH_COST) +
      WORK_W'((u_dut.u_sym_queue.stored_r != '0) && !u_dut.u_sym_queue.head_valid_r) +
      WORK_W'((u_dut.u_prach_queue.stored_r != '0) && !u_dut.u_prach_queue.head_valid_r) +
      WORK_W'(1);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stall_d_r    <= 1'b0;
      drain_wait_r <= 1'b0;
      drain_age_r  <= '0;
      drain_run_r  <= '0;
      drain_work_r <= '0;
    end else begin
      stall_d_r    <= stall;
      drain_wait_r <= drain_wait && !drain_done;
      drain_work_r <= drain_work;
      if (!drain_wait || drain_done) begin
        drain_age_r <= '0;
        drain_run_r <= '0;
      end else begin
        drain_age_r <= (drain_age == 3'd7) ? drain_age : drain_age + 1'b1;
        drain_run_r <= drain_run + WORK_W'(!stall);
      end
    end
  end

  // The drain ends within DRAIN_MAX cycles of the flush start plus the
  // cycles its returns were held off, and from the third cycle on every
  // cycle that was not held off lowers its work.
  always_comb begin
    if (rst_n) begin
      if (drain_wait && !drain_done) begin
        p_drain_end : assert (drain_run < WORK_W'(DRAIN_MAX));
      end
      if (drain_wait && !drain_done && (drain_age == 3'd2)) begin
        p_drain_start : assert (drain_work <= WORK_W'(DRAIN_MAX - 2));
      end
      if (drain_wait && !drain_done && (drain_age > 3'd2)) begin
        p_drain_progress :
        assert (stall_d_r ? (drain_work <= drain_work_r) : (drain_work < drain_work_r));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (drain_wait_r) begin
        h_drain_flush :
        assert (flush_d_r && (drain_age_r != '0) && (drain_run_r <= WORK_W'(DRAIN_MAX)) &&
                (flush_len_r == drain_age_r));
      end
      if (drain_wait && !drain_done && (drain_age >= 3'd2)) begin
        h_drain_work : assert ((drain_run + drain_work) <= WORK_W'(DRAIN_MAX));
      end
      if (!busy) h_idle : assert (drain_done);
    end
  end

  // COVER
  always_comb begin
    if (rst_n) begin
      c_sym_hand : cover (hand && !job.prach);
      c_prach_held : cover (load_sym && !drain && (prach_wait != '0));
      c_flush_work : cover (drop && (out_pages != '0) && ((sym_live + prach_live) > 6'd2));
      c_drain_stall : cover (drain_wait && stall && stall_d_r && (sym_live > 6'd1));
    end
  end

endmodule
