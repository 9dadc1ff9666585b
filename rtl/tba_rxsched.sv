// Receive scheduler: symbol and PRACH job queues in front of the FFT, and the receive page allocator.
module tba_rxsched
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_flush,
    // finished windows and captures
    input  logic                                   i_sym_job_valid,
    input  rx_job_t                                i_sym_job,
    input  logic                                   i_prach_job_valid,
    input  rx_job_t                                i_prach_job,
    // a window is in its tail, no PRACH job starts
    input  logic                                   i_sym_tail,
    // FFT
    output logic                                   o_job_valid,
    output rx_job_t                                o_job,
    input  logic                                   i_job_ready,
    // page takes of the window and PRACH units
    input  logic                                   i_win_take,
    input  logic                                   i_prach_take,
    output logic                                   o_page_ready,
    output logic    [               RX_PAGE_W-1:0] o_page,
    // page returns
    input  logic                                   i_fft_ret_valid,
    input  logic    [               RX_PAGE_W-1:0] i_fft_ret_page,
    output logic                                   o_fft_ret_ready,
    input  logic                                   i_win_ret_valid,
    input  logic    [               RX_PAGE_W-1:0] i_win_ret_page,
    output logic                                   o_win_ret_ready,
    input  logic                                   i_prach_ret_valid,
    input  logic    [               RX_PAGE_W-1:0] i_prach_ret_page,
    output logic                                   o_prach_ret_ready,
    // page frees of the packer
    input  logic                                   i_free_valid,
    input  logic    [               RX_PAGE_W-1:0] i_free_page,
    // free queue entries
    output logic    [  $clog2(RX_SYM_QUEUE+1)-1:0] o_sym_room,
    output logic    [$clog2(RX_PRACH_QUEUE+1)-1:0] o_prach_room,
    // status
    output logic    [                 RX_PAGE_W:0] o_free_cnt,
    output logic    [                 RX_PAGE_W:0] o_free_min,
    output logic                                   o_busy
);

  localparam int unsigned JOB_W = $bits(rx_job_t);
  localparam int unsigned SYM_CNT_W = $clog2(RX_SYM_QUEUE + 1);
  localparam int unsigned PRACH_CNT_W = $clog2(RX_PRACH_QUEUE + 1);
  localparam int unsigned SLOT_W = $clog2(PAGES_PER_SYM);

  // JOB QUEUES
  logic                      sym_valid;
  rx_job_t                   sym_head;
  logic                      sym_pop;
  logic    [  SYM_CNT_W-1:0] sym_count;
  logic                      prach_valid;
  rx_job_t                   prach_head;
  logic                      prach_pop;
  logic    [PRACH_CNT_W-1:0] prach_count;

  tba_rxsched_fifo #(
      .DEPTH(RX_SYM_QUEUE),
      .WIDTH(JOB_W)
  ) u_sym_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_sym_job_valid),
      .i_push_data(i_sym_job),
      .o_valid    (sym_valid),
      .o_data     (sym_head),
      .i_pop      (sym_pop),
      .o_count    (sym_count)
  );

  tba_rxsched_fifo #(
      .DEPTH(RX_PRACH_QUEUE),
      .WIDTH(JOB_W)
  ) u_prach_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_prach_job_valid),
      .i_push_data(i_prach_job),
      .o_valid    (prach_valid),
      .o_data     (prach_head),
      .i_pop      (prach_pop),
      .o_count    (prach_count)
  );

  // OUTPUT REGISTER AND FLUSH DRAIN
  // The output register holds the next job for the FFT. While a flush
  // drains, the same register holds each dropped job until its pages are
  // returned, one per cycle.
  logic                    out_valid_r;
  rx_job_t                 out_job_r;
  logic                    drain_r;
  logic    [     SLOT_W:0] drain_idx_r;
  logic    [     SLOT_W:0] drain_pages;
  logic                    drain_ret_valid;
  logic    [RX_PAGE_W-1:0] drain_ret_page;
  logic                    drain_ret_ready;
  logic                    drain_last;
  logic                    handed;
  logic                    out_free;
  logic                    load_sym;
  logic                    load_prach;
  logic                    queues_empty;

  assign handed = out_valid_r && !drain_r && i_job_ready;
  assign drain_pages = out_job_r.lost ? '0 : (out_job_r.prach ? (SLOT_W + 1)'(PRACH_PAGES) : (SLOT_W + 1)'(PAGES_PER_SYM));
  assign drain_ret_valid = drain_r && out_valid_r && (drain_idx_r != drain_pages);
  assign drain_ret_page = out_job_r.pages[drain_idx_r[SLOT_W-1:0]];
  assign drain_last = drain_r && out_valid_r
      && ((drain_idx_r == drain_pages) || (drain_ret_ready && (drain_idx_r + 1'b1 == drain_pages)));
  assign out_free = !out_valid_r || handed || drain_last;

  // A PRACH job goes out only when no symbol job is queued, including one
  // still on its way from the register file to the queue's head, and not in
  // a window's tail, so that it never runs in front of a burst of symbol
  // jobs. A flush drains it regardless.
  assign load_sym = out_free && sym_valid;
  assign load_prach = out_free && !sym_valid && (sym_count == '0) && prach_valid &&
      (!i_sym_tail || drain_r);
  assign sym_pop = load_sym;
  assign prach_pop = load_prach;
  assign queues_empty = (sym_count == '0) && (prach_count == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      drain_r     <= 1'b0;
      drain_idx_r <= '0;
    end else begin
      if (load_sym || load_prach) begin
        out_valid_r <= 1'b1;
      end else if (out_free) begin
        out_valid_r <= 1'b0;
      end
      drain_r <= i_flush || (drain_r && (out_valid_r || !queues_empty));
      if (out_free) begin
        drain_idx_r <= '0;
      end else if (drain_ret_valid && drain_ret_ready) begin
        drain_idx_r <= drain_idx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_sym) begin
      out_job_r <= sym_head;
    end else if (load_prach) begin
      out_job_r <= prach_head;
    end
  end

  assign o_job_valid = out_valid_r && !drain_r;
  assign o_job = out_job_r;

  // QUEUE ROOM
  // Free entries as the queues stood at the start of the cycle, so a push
  // shows in the room two cycles later. The window and PRACH units hold
  // their promise of an entry until then.
  logic [  SYM_CNT_W-1:0] sym_room_r;
  logic [PRACH_CNT_W-1:0] prach_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_room_r   <= SYM_CNT_W'(RX_SYM_QUEUE);
      prach_room_r <= PRACH_CNT_W'(RX_PRACH_QUEUE);
    end else begin
      sym_room_r   <= SYM_CNT_W'(RX_SYM_QUEUE) - sym_count;
      prach_room_r <= PRACH_CNT_W'(RX_PRACH_QUEUE) - prach_count;
    end
  end

  assign o_sym_room   = sym_room_r;
  assign o_prach_room = prach_room_r;

  // RETURN MERGE
  // FFT returns come first, because the FFT holds one return and the next
  // can follow 256 cycles later. They cost the window unit one cycle in 256,
  // and a window cannot reuse a page slot before its return is taken, so
  // window returns come next.
  logic                 alloc_ret_valid;
  logic [RX_PAGE_W-1:0] alloc_ret_page;
  logic                 alloc_ret_ready;

  assign alloc_ret_valid = i_fft_ret_valid || i_win_ret_valid || i_prach_ret_valid || drain_ret_valid;

  always_comb begin
    if (i_fft_ret_valid) begin
      alloc_ret_page = i_fft_ret_page;
    end else if (i_win_ret_valid) begin
      alloc_ret_page = i_win_ret_page;
    end else if (i_prach_ret_valid) begin
      alloc_ret_page = i_prach_ret_page;
    end else begin
      alloc_ret_page = drain_ret_page;
    end
  end

  assign o_fft_ret_ready = alloc_ret_ready;
  assign o_win_ret_ready = alloc_ret_ready && !i_fft_ret_valid;
  assign o_prach_ret_ready = alloc_ret_ready && !i_fft_ret_valid && !i_win_ret_valid;
  assign drain_ret_ready = alloc_ret_ready && !i_fft_ret_valid && !i_win_ret_valid && !i_prach_ret_valid;

  // PAGE ALLOCATOR
  // A take of the PRACH unit in the cycle of a window take is not served.
  logic                              alloc_take;
  logic [        0:0][RX_PAGE_W-1:0] alloc_pages;
  logic [RX_PAGE_W:0]                alloc_free_cnt;
  logic                              bad_free;

  assign alloc_take = i_win_take || i_prach_take;

  tba_sched_pages #(
      .N_PAGES(RX_N_PAGE),
      .PER_JOB(1),
      .ID_W   (RX_PAGE_W)
  ) u_pages (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_ready     (o_page_ready),
      .o_pages     (alloc_pages),
      .i_take      (alloc_take),
      .i_free_valid(i_free_valid),
      .i_free_page (i_free_page),
      .i_ret_valid (alloc_ret_valid),
      .i_ret_page  (alloc_ret_page),
      .o_ret_ready (alloc_ret_ready),
      .o_free_cnt  (alloc_free_cnt),
      .o_bad_free  (bad_free)
  );

  assign o_page = alloc_pages[0];

  // STATUS
  logic [RX_PAGE_W:0] free_cnt_r;
  logic [RX_PAGE_W:0] free_min_r;
  logic               busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cnt_r <= (RX_PAGE_W + 1)'(RX_N_PAGE);
      free_min_r <= (RX_PAGE_W + 1)'(RX_N_PAGE);
      busy_r     <= 1'b0;
    end else begin
      free_cnt_r <= alloc_free_cnt;
      if (alloc_free_cnt < free_min_r) begin
        free_min_r <= alloc_free_cnt;
      end
      busy_r <= out_valid_r || !queues_empty || i_sym_job_valid || i_prach_job_valid;
    end
  end

  assign o_free_cnt = free_cnt_r;
  assign o_free_min = free_min_r;
  assign o_busy = busy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_win_take || i_prach_take) |-> o_page_ready)
  else $error("tba_rxsched: page taken while none is ready");

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_win_take && i_prach_take))
  else $error("tba_rxsched: window and PRACH take in one cycle, the PRACH take is not served");

  a_no_bad_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_free)
  else
    $error(
        "tba_rxsched: free or return of page %0d that is not owned",
        $sampled(
            i_free_valid
        ) ? $sampled(
            i_free_page
        ) : $sampled(
            alloc_ret_page
        )
    );

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && !i_job_ready) |=> (drain_r || (o_job_valid && $stable(
      o_job
  ))))
  else $error("tba_rxsched: job withdrawn or changed before the FFT took it");

  a_prach_not_in_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_prach |-> (!i_sym_tail || drain_r))
  else $error("tba_rxsched: PRACH job issued in a window's tail");

  c_prach_held_in_tail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    out_free && !sym_valid && (sym_count == '0) && prach_valid && i_sym_tail);

  a_prach_behind_sym :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_prach |-> (sym_count == '0))
  else $error("tba_rxsched: PRACH job issued while a symbol job waits");

  a_fft_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fft_ret_valid && !o_fft_ret_ready) |=> (i_fft_ret_valid && $stable(
      i_fft_ret_page
  )))
  else $error("tba_rxsched: FFT return withdrawn before it was taken");

  a_win_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_win_ret_valid && !o_win_ret_ready) |=> (i_win_ret_valid && $stable(
      i_win_ret_page
  )))
  else $error("tba_rxsched: window return withdrawn before it was taken");

  a_prach_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_prach_ret_valid && !o_prach_ret_ready) |=> (i_prach_ret_valid && $stable(
      i_prach_ret_page
  )))
  else $error("tba_rxsched: PRACH return withdrawn before it was taken");

  // QUEUED PAGE CENSUS
  // Pages of queued jobs, the output register included. Each is owned by the
  // allocator, sits in one job only, and leaves the set at the hand-off to
  // the FFT or by the drain; the packer and the units never free one.
  logic [RX_N_PAGE-1:0] queued_r;

  function automatic int unsigned page_count(input logic lost, input logic prach);
    return lost ? 0 : (prach ? PRACH_PAGES : PAGES_PER_SYM);
  endfunction

  function automatic logic [RX_N_PAGE-1:0] job_pages(input int unsigned count,
                                                     input rx_page_list_t pages);
    logic [RX_N_PAGE-1:0] mask;
    mask = '0;
    for (int slot = 0; slot < PAGES_PER_SYM; slot++) begin
      if (32'(slot) < count && 32'(pages[slot]) < RX_N_PAGE) begin
        mask[pages[slot]] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic job_pages_distinct(input int unsigned count, input rx_page_list_t pages);
    for (int slot = 0; slot < PAGES_PER_SYM; slot++) begin
      for (int other = slot + 1; other < PAGES_PER_SYM; other++) begin
        if (32'(other) < count && pages[slot] == pages[other]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic        [RX_N_PAGE-1:0] sym_push_pages;
  logic        [RX_N_PAGE-1:0] prach_push_pages;
  logic        [RX_N_PAGE-1:0] out_pages;
  logic        [RX_N_PAGE-1:0] unit_frees;
  logic                        push_distinct;
  int unsigned                 sym_count_pages;
  int unsigned                 prach_count_pages;

  always_comb begin
    sym_count_pages = page_count(i_sym_job.lost, i_sym_job.prach);
    prach_count_pages = page_count(i_prach_job.lost, i_prach_job.prach);
    sym_push_pages = i_sym_job_valid ? job_pages(sym_count_pages, i_sym_job.pages) : '0;
    prach_push_pages = i_prach_job_valid ? job_pages(prach_count_pages, i_prach_job.pages) : '0;
    out_pages = job_pages(page_count(out_job_r.lost, out_job_r.prach), out_job_r.pages);
    push_distinct = (!i_sym_job_valid || job_pages_distinct(sym_count_pages, i_sym_job.pages)) &&
        (!i_prach_job_valid || job_pages_distinct(prach_count_pages, i_prach_job.pages));
    unit_frees = '0;
    if (i_free_valid && 32'(i_free_page) < RX_N_PAGE) unit_frees[i_free_page] = 1'b1;
    if (i_fft_ret_valid && o_fft_ret_ready && 32'(i_fft_ret_page) < RX_N_PAGE)
      unit_frees[i_fft_ret_page] = 1'b1;
    if (i_win_ret_valid && o_win_ret_ready && 32'(i_win_ret_page) < RX_N_PAGE)
      unit_frees[i_win_ret_page] = 1'b1;
    if (i_prach_ret_valid && o_prach_ret_ready && 32'(i_prach_ret_page) < RX_N_PAGE) begin
      unit_frees[i_prach_ret_page] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      queued_r <= (queued_r | sym_push_pages | prach_push_pages)
          & ~((handed ? out_pages : '0)
              | ((drain_ret_valid && drain_ret_ready) ? (RX_N_PAGE'(1) << drain_ret_page) : '0));
    end
  end

  a_push_pages_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_distinct)
  else $error("tba_rxsched: a job names one page twice");

  a_push_pages_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((queued_r & (sym_push_pages | prach_push_pages)) == '0) && ((sym_push_pages & prach_push_pages) == '0))
  else $error("tba_rxsched: a pushed job names a page of a queued job");

  a_push_pages_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((sym_push_pages | prach_push_pages) & ~u_pages.owned_r) == '0)
  else $error("tba_rxsched: a pushed job names a page the allocator has not given out");

  a_queued_not_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queued_r & unit_frees) == '0)
  else $error("tba_rxsched: a page of a queued job is freed or returned by a unit");

  a_queued_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queued_r & ~u_pages.owned_r) == '0)
  else $error("tba_rxsched: a queued page is not owned");

  c_both_takes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_win_take && o_page_ready);
  c_fft_ret_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_ret_valid && !o_fft_ret_ready);
  c_fft_ret_before_win :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_ret_valid && i_win_ret_valid);
  c_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drain_ret_valid && drain_ret_ready);
`endif

endmodule
