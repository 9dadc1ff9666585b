// Page allocator of the scheduler: a free list of page ids with a staging set for the next job.
module tba_sched_pages #(
    parameter int unsigned N_PAGES = 88,
    parameter int unsigned PER_JOB = 8,
    parameter int unsigned ID_W    = 7
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // staging set, taken whole by a starting job
    output logic                         o_ready,
    output logic [PER_JOB-1:0][ID_W-1:0] o_pages,
    input  logic                         i_take,
    // pages freed after their last read
    input  logic                         i_free_valid,
    input  logic [   ID_W-1:0]           i_free_page,
    // pages returned by the scheduler itself
    input  logic                         i_ret_valid,
    input  logic [   ID_W-1:0]           i_ret_page,
    output logic                         o_ret_ready,
    // status
    output logic [     ID_W:0]           o_free_cnt,
    output logic                         o_bad_free
);

  localparam int unsigned PTR_W = $clog2(N_PAGES);
  localparam int unsigned CNT_W = $clog2(N_PAGES + 1);
  localparam int unsigned SLOT_W = (PER_JOB > 1) ? $clog2(PER_JOB) : 1;

  // FREE LIST
  logic [N_PAGES-1:0][ID_W-1:0] list_r;
  logic [  PTR_W-1:0]           rd_ptr_r;
  logic [  PTR_W-1:0]           wr_ptr_r;
  logic [  CNT_W-1:0]           list_cnt_r;

  // STAGING SET AND OWNERSHIP
  logic [PER_JOB-1:0][ID_W-1:0] stage_r;
  logic [PER_JOB-1:0]           stage_valid_r;
  logic [N_PAGES-1:0]           owned_r;

  // PUSH SELECT
  // A free of a page we do not own is dropped, so the list never holds a
  // page twice even if a consumer misbehaves; o_bad_free reports it.
  logic                         push_src_free;
  logic                         push;
  logic [   ID_W-1:0]           push_page;
  logic                         free_owned;
  logic                         ret_owned;

  assign free_owned = (32'(i_free_page) < N_PAGES) && owned_r[i_free_page];
  assign ret_owned = (32'(i_ret_page) < N_PAGES) && owned_r[i_ret_page];
  assign push_src_free = i_free_valid;
  assign o_ret_ready = !i_free_valid;
  assign push = push_src_free ? free_owned : (i_ret_valid && ret_owned);
  assign push_page = push_src_free ? i_free_page : i_ret_page;
  assign o_bad_free = (i_free_valid && !free_owned) || (i_ret_valid && o_ret_ready && !ret_owned);

  // POP INTO STAGING
  logic              stage_hole;
  logic [SLOT_W-1:0] hole_idx;
  logic              pop;

  always_comb begin
    stage_hole = 1'b0;
    hole_idx   = '0;
    for (int slot = PER_JOB - 1; slot >= 0; slot--) begin
      if (!stage_valid_r[slot]) begin
        stage_hole = 1'b1;
        hole_idx   = SLOT_W'(slot);
      end
    end
  end

  assign pop = stage_hole && (list_cnt_r != '0) && !i_take;
  assign o_ready = &stage_valid_r;
  assign o_pages = stage_r;

  // LIST UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int page = 0; page < N_PAGES; page++) begin
        list_r[page] <= ID_W'(page);
      end
      rd_ptr_r   <= '0;
      wr_ptr_r   <= '0;
      list_cnt_r <= CNT_W'(N_PAGES);
    end else begin
      if (push) begin
        list_r[wr_ptr_r] <= push_page;
        wr_ptr_r <= (32'(wr_ptr_r) == N_PAGES - 1) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (32'(rd_ptr_r) == N_PAGES - 1) ? '0 : rd_ptr_r + 1'b1;
      end
      if (push && !pop) begin
        list_cnt_r <= list_cnt_r + 1'b1;
      end else if (pop && !push) begin
        list_cnt_r <= list_cnt_r - 1'b1;
      end
    end
  end

  // STAGING AND OWNERSHIP UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      owned_r       <= '0;
    end else begin
      if (i_take && o_ready) begin
        stage_valid_r <= '0;
        for (int slot = 0; slot < PER_JOB; slot++) begin
          owned_r[stage_r[slot]] <= 1'b1;
        end
      end else if (pop) begin
        stage_valid_r[hole_idx] <= 1'b1;
      end
      if (push) begin
        owned_r[push_page] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // The read pointer stays below N_PAGES; the guard only makes that visible to synthesis
    if (pop) begin
      stage_r[hole_idx] <= (32'(rd_ptr_r) < N_PAGES) ? list_r[rd_ptr_r] : '0;
    end
  end

  // FREE COUNT
  logic [CNT_W-1:0] staged_cnt;

  always_comb begin
    staged_cnt = '0;
    for (int slot = 0; slot < PER_JOB; slot++) begin
      staged_cnt = staged_cnt + CNT_W'(stage_valid_r[slot]);
    end
  end

  assign o_free_cnt = (ID_W + 1)'(list_cnt_r + staged_cnt);

  // ASSERTIONS
`ifndef SYNTHESIS

  a_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(rd_ptr_r) < N_PAGES) && (32'(wr_ptr_r) < N_PAGES))
  else $error("tba_sched_pages: free list pointer beyond %0d pages", N_PAGES);

  // Each page exactly once in the owned set, the staging set and the list.
  // A set of pages seen once and one of pages seen twice keep the check
  // linear in the pool size, which matters because it runs every cycle.
  function automatic logic all_pages_once();
    logic [N_PAGES-1:0] once;
    logic [N_PAGES-1:0] twice;
    logic [N_PAGES-1:0] hit;
    once  = owned_r;
    twice = '0;
    for (int slot = 0; slot < PER_JOB; slot++) begin
      hit   = stage_valid_r[slot] ? N_PAGES'(1) << stage_r[slot] : '0;
      twice = twice | (once & hit);
      once  = once | hit;
    end
    for (int idx = 0; idx < N_PAGES; idx++) begin
      hit   = (32'(idx) < 32'(list_cnt_r)) ? N_PAGES'(1) << list_r[(32'(rd_ptr_r)+idx)%N_PAGES] : '0;
      twice = twice | (once & hit);
      once  = once | hit;
    end
    return (&once) && !(|twice);
  endfunction

  function automatic logic take_fresh();
    for (int slot = 0; slot < PER_JOB; slot++) begin
      if (owned_r[stage_r[slot]]) return 1'b0;
      for (int other = slot + 1; other < PER_JOB; other++) begin
        if (stage_r[slot] == stage_r[other]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [CNT_W:0] owned_cnt;
  always_comb begin
    owned_cnt = '0;
    for (int page = 0; page < N_PAGES; page++) begin
      owned_cnt = owned_cnt + (CNT_W + 1)'(owned_r[page]);
    end
  end

  logic list_ok;
  logic changed_r;
  logic take_ok;
  logic census_ok;

  // Checks go through signals so that assertions see sampled values
  always_comb begin
    take_ok   = take_fresh();
    census_ok = all_pages_once();
  end

  // The page census is costly in simulation, so it runs only after a change
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      changed_r <= 1'b1;
    end else begin
      changed_r <= push || pop || i_take;
    end
  end

  assign list_ok = (32'(list_cnt_r) <= N_PAGES) && (32'(rd_ptr_r) < N_PAGES) && (32'(wr_ptr_r) < N_PAGES)
      && (32'(wr_ptr_r) == (32'(rd_ptr_r) + 32'(list_cnt_r)) % N_PAGES);

`ifdef FORMAL
  // One-expression forms for the prover
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      p_take_ready : assert (!i_take || o_ready);
      p_given_once : assert (!(i_take && o_ready) || take_ok);
      p_freed_once : assert (!push || owned_r[push_page]);
      p_none_lost : assert (census_ok);
      p_list_ok : assert (list_ok);
      p_count : assert (32'(owned_cnt) + 32'(o_free_cnt) == N_PAGES);
    end
  end
`else
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_ready)
  else $error("tba_sched_pages: take while the staging set is short");

  a_given_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_take && o_ready) |-> take_ok)
  else $error("tba_sched_pages: page given twice");

  a_freed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_bad_free)
  else
    $error(
        "tba_sched_pages: page %0d freed but not owned", i_free_valid ? i_free_page : i_ret_page
    );

  a_push_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> owned_r[push_page])
  else $error("tba_sched_pages: page %0d pushed to the free list while not owned", push_page);

  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) changed_r |-> census_ok)
  else $error("tba_sched_pages: a page is lost or held twice");

  a_list_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_ok)
  else $error("tba_sched_pages: free list pointers inconsistent");

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (32'(owned_cnt) + 32'(o_free_cnt) == N_PAGES))
  else $error("tba_sched_pages: owned plus free differs from the pool size");
`endif
`endif

endmodule
