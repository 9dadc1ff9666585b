// PRACH capture: writes each repetition's 1,024 samples of a stream into four pool pages and issues its job.
module tba_prach_cap
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,
    // records of the carriers' running occasions
    input  prach_rec_t    [   N_CAR-1:0]     i_rec,
    // a stream starts an occasion, or comes near its first sample
    input  logic                             i_open,
    input  logic                             i_want_first,
    input  logic          [STREAM_W-1:0]     i_stream,
    // capture samples, in order per stream
    input  logic                             i_smp_valid,
    input  logic          [STREAM_W-1:0]     i_smp_stream,
    input  cplx16_t                          i_smp_iq,
    // page takes
    output logic                             o_take,
    input  logic                             i_page_ready,
    input  logic          [RX_PAGE_W-1:0]    i_page,
    // page returns of dropped captures and of a flush
    output logic                             o_ret_valid,
    output logic          [RX_PAGE_W-1:0]    o_ret_page,
    input  logic                             i_ret_ready,
    // pool writes
    output logic                             o_pool_we,
    output logic          [RX_PAGE_W-1:0]    o_pool_page,
    output logic          [          7:0]    o_pool_addr,
    output cplx16_t                          o_pool_wdata,
    input  logic                             i_pool_wready,
    // finished repetitions
    output logic                             o_job_valid,
    output rx_job_t                          o_job,
    output logic                             o_done,       // a stream's last job left
    output logic          [STREAM_W-1:0]     o_done_stream,
    output logic                             o_overrun,
    output logic                             o_busy
);

  localparam int unsigned SEQ_LEN = 1024;
  localparam int unsigned CNT_W = 11;  // repetition and sample
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned N_SLOT = PRACH_PAGES + 1;  // capture pages and the spare
  localparam int unsigned SPARE = PRACH_PAGES;
  localparam int unsigned PREFETCH = 8;  // samples ahead of a page's first sample
  localparam logic [7:0] WANT_AT = 8'(PAGE_WORDS - PREFETCH);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);

  typedef logic [PRACH_PAGES-1:0][RX_PAGE_W-1:0] slot_pages_t;

  // Pool write, or the end of a repetition whose capture was dropped
  typedef struct packed {
    logic                 we;
    logic                 last;   // last sample of a repetition: a job follows
    logic                 final_rep;
    logic                 rep;
    logic [STREAM_W-1:0]  stream;
    logic [RX_PAGE_W-1:0] page;
    logic [7:0]           addr;
    cplx16_t              data;
  } entry_t;

  // STREAM STATE
  logic        [N_STREAM-1:0][   CNT_W-1:0] cnt_r;
  logic        [N_STREAM-1:0]               lost_r;
  slot_pages_t [N_STREAM-1:0]               pages_r;
  logic        [N_STREAM-1:0][PRACH_PAGES-1:0] held_r;  // slots holding pages of the repetition
  logic        [N_STREAM-1:0][RX_PAGE_W-1:0] spare_r;
  logic        [N_STREAM-1:0]               spare_valid_r;
  logic        [N_STREAM-1:0]               want_r;
  logic        [N_STREAM-1:0][  N_SLOT-1:0] ret_r;  // slots owing a return
  logic        [N_STREAM-1:0]               pend_r;  // a job waits behind its last write

  logic        [N_STREAM-1:0][   CNT_W-1:0] cnt_nxt;
  logic        [N_STREAM-1:0]               lost_nxt;
  slot_pages_t [N_STREAM-1:0]               pages_nxt;
  logic        [N_STREAM-1:0][PRACH_PAGES-1:0] held_nxt;
  logic        [N_STREAM-1:0][RX_PAGE_W-1:0] spare_nxt;
  logic        [N_STREAM-1:0]               spare_valid_nxt;
  logic        [N_STREAM-1:0]               want_nxt;
  logic        [N_STREAM-1:0][  N_SLOT-1:0] ret_nxt;
  logic        [N_STREAM-1:0]               pend_nxt;

  // PAGE TAKES
  // Round robin over the streams that want a page and have room for it.
  logic [N_STREAM-1:0] take_req;
  logic [STREAM_W-1:0] take_rr_r;
  logic [STREAM_W-1:0] take_stream;
  logic                take_any;
  logic                take;

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      take_req[s] = want_r[s] && !spare_valid_r[s] && !ret_r[s][SPARE];
    end
    take_any    = 1'b0;
    take_stream = '0;
    for (int off = N_STREAM - 1; off >= 0; off--) begin
      if (take_req[STREAM_W'(32'(take_rr_r) + off)]) begin
        take_any    = 1'b1;
        take_stream = STREAM_W'(32'(take_rr_r) + off);
      end
    end
  end

  assign take   = i_rst_n && i_page_ready && take_any && !i_flush;
  assign o_take = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_rr_r <= '0;
    end else if (take) begin
      take_rr_r <= take_stream + 1'b1;
    end
  end

  // RETURN PICK
  // The lowest stream with a slot owing a return, and in it the lowest slot.
  logic [N_STREAM-1:0]                stream_owes;
  logic [N_STREAM-1:0][SLOT_W:0]      owed_slot;
  logic [N_STREAM-1:0][RX_PAGE_W-1:0] owed_page;
  logic                               ret_any;
  logic [STREAM_W-1:0]                ret_stream;
  logic                               ret_load;
  logic [N_STREAM-1:0][N_SLOT-1:0]    ret_taken;
  logic                               ret_valid_r;
  logic [RX_PAGE_W-1:0]               ret_page_r;

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      stream_owes[s] = ret_r[s] != '0;
      owed_slot[s]   = '0;
      for (int slot = N_SLOT - 1; slot >= 0; slot--) begin
        if (ret_r[s][slot]) owed_slot[s] = (SLOT_W + 1)'(slot);
      end
      owed_page[s] = owed_slot[s][SLOT_W] ? spare_r[s] : pages_r[s][owed_slot[s][SLOT_W-1:0]];
    end
    ret_any    = 1'b0;
    ret_stream = '0;
    for (int s = N_STREAM - 1; s >= 0; s--) begin
      if (stream_owes[s]) begin
        ret_any    = 1'b1;
        ret_stream = STREAM_W'(s);
      end
    end
    ret_load  = ret_any && (!ret_valid_r || i_ret_ready);
    ret_taken = '0;
    if (ret_load) ret_taken[ret_stream][owed_slot[ret_stream]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else if (ret_load) begin
      ret_valid_r <= 1'b1;
    end else if (i_ret_ready) begin
      ret_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_load) begin
      ret_page_r <= owed_page[ret_stream];
    end
  end

  // No transfer leaves while the unit is in reset
  assign o_ret_valid = i_rst_n && ret_valid_r;
  assign o_ret_page  = ret_page_r;

  // SAMPLE
  logic [STREAM_W-1:0]  stream;
  logic [2:0]           format;
  logic                 two_reps;
  logic [CNT_W-1:0]     cnt;
  logic                 rep;
  logic [9:0]           pos;
  logic [SLOT_W-1:0]    slot;
  logic                 part_start;
  logic                 rep_start;
  logic                 lost_before;
  logic                 take_here;
  logic [RX_PAGE_W-1:0] spare_now;
  logic                 spare_ok;
  logic                 drop;
  logic                 lost_now;
  logic                 write;
  logic                 last;
  logic                 final_rep;
  entry_t               entry;

  assign stream      = i_smp_stream;
  assign format      = i_rec[stream_car(stream)].cfg.format;
  assign two_reps    = (format == 3'd2) || (format == 3'd3);
  assign cnt         = cnt_r[stream];
  assign rep         = cnt[CNT_W-1];
  assign pos         = cnt[9:0];
  assign slot        = pos[9:8];
  assign part_start  = (pos[7:0] == 8'd0);
  assign rep_start   = (pos == '0);
  assign lost_before = lost_r[stream] && !rep_start;
  assign take_here   = take && (take_stream == stream);

  // A page that arrives in the cycle it is needed is used at once
  assign spare_now = take_here ? i_page : spare_r[stream];
  assign spare_ok  = (spare_valid_r[stream] || take_here) && !ret_r[stream][SPARE];
  assign drop      = i_smp_valid && part_start && !lost_before && !spare_ok;
  assign lost_now  = lost_before || drop;
  assign write     = i_smp_valid && !lost_now;
  assign last      = (pos == 10'(SEQ_LEN - 1));
  assign final_rep = last && (rep == two_reps);

  always_comb begin
    entry           = '0;
    entry.we        = write;
    entry.last      = last;
    entry.final_rep = final_rep;
    entry.rep       = rep;
    entry.stream    = stream;
    entry.page      = part_start ? spare_now : pages_r[stream][slot];
    entry.addr      = pos[7:0];
    entry.data      = i_smp_iq;
  end

  // WRITE QUEUE
  // Format 4 samples arrive at most one every other cycle, a decimator output
  // at most one every 34 cycles, and the port takes a write in at least one
  // cycle of two, so a sample never finds more than one entry waiting
  // (assertion below).
  entry_t [FIFO_DEPTH-1:0] fifo_r;
  logic   [    FIFO_W-1:0] fifo_rd_r;
  logic   [    FIFO_W-1:0] fifo_wr_r;
  logic   [      FIFO_W:0] fifo_cnt_r;
  logic                    push;
  logic                    pop;
  logic                    out_valid_r;
  entry_t                  out_r;
  logic                    out_taken;

  assign push      = i_smp_valid && !i_flush && (write || last);
  assign out_taken = out_valid_r && (!out_r.we || i_pool_wready);
  assign pop       = (fifo_cnt_r != '0) && (!out_valid_r || out_taken) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_rd_r   <= '0;
      fifo_wr_r   <= '0;
      fifo_cnt_r  <= '0;
      out_valid_r <= 1'b0;
    end else if (i_flush) begin
      fifo_rd_r   <= '0;
      fifo_wr_r   <= '0;
      fifo_cnt_r  <= '0;
      out_valid_r <= 1'b0;
    end else begin
      fifo_rd_r   <= fifo_rd_r + FIFO_W'(pop);
      fifo_wr_r   <= fifo_wr_r + FIFO_W'(push);
      fifo_cnt_r  <= fifo_cnt_r + (FIFO_W + 1)'(push) - (FIFO_W + 1)'(pop);
      out_valid_r <= pop || (out_valid_r && !out_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[fifo_wr_r] <= entry;
    end
    if (pop) begin
      out_r <= fifo_r[fifo_rd_r];
    end
  end

  assign o_pool_we    = i_rst_n && out_valid_r && out_r.we;
  assign o_pool_page  = out_r.page;
  assign o_pool_addr  = out_r.addr;
  assign o_pool_wdata = out_r.data;

  // JOBS
  // A repetition's job leaves in the cycle after its last write is taken.
  logic                job_load;
  logic [STREAM_W-1:0] job_stream;
  logic                job_valid_r;
  rx_job_t             job_r;
  logic                done_r;
  logic [STREAM_W-1:0] done_stream_r;

  assign job_load   = out_taken && out_r.last && !i_flush;
  assign job_stream = out_r.stream;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      job_valid_r <= job_load;
      done_r      <= job_load && out_r.final_rep;
    end
  end

  logic          job_car;
  rx_page_list_t job_pages;

  assign job_car = stream_car(job_stream);

  always_comb begin
    job_pages = '0;
    if (out_r.we) begin
      job_pages[PRACH_PAGES-1:0] = pages_r[job_stream];
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_load) begin
      job_r           <= '0;
      job_r.prach     <= 1'b1;
      job_r.lost      <= !out_r.we;
      job_r.stream    <= job_stream;
      job_r.sfn       <= i_rec[job_car].sfn;
      job_r.subframe  <= i_rec[job_car].subframe;
      job_r.symbol    <= 4'(out_r.rep);
      job_r.n_rb      <= RB_W'(i_rec[job_car].cfg.format);
      job_r.fft_shift <= i_rec[job_car].cfg.fft_shift;
      job_r.pages     <= job_pages;
      done_stream_r   <= job_stream;
    end
  end

  assign o_job_valid   = i_rst_n && job_valid_r;
  assign o_job         = job_r;
  assign o_done        = done_r;
  assign o_done_stream = done_stream_r;

  // NEXT STATE
  always_comb begin
    cnt_nxt         = cnt_r;
    lost_nxt        = lost_r;
    pages_nxt       = pages_r;
    held_nxt        = held_r;
    spare_nxt       = spare_r;
    spare_valid_nxt = spare_valid_r;
    want_nxt        = want_r;
    ret_nxt         = ret_r & ~ret_taken;
    pend_nxt        = pend_r;

    if (take) begin
      spare_nxt[take_stream]       = i_page;
      spare_valid_nxt[take_stream] = 1'b1;
      want_nxt[take_stream]        = 1'b0;
    end

    if (i_open) begin
      cnt_nxt[i_stream]  = '0;
      lost_nxt[i_stream] = 1'b0;
    end
    if (i_want_first && !spare_valid_nxt[i_stream]) begin
      want_nxt[i_stream] = 1'b1;
    end

    if (i_smp_valid) begin
      cnt_nxt[stream]  = cnt + 1'b1;
      lost_nxt[stream] = lost_now;
      if (write && part_start) begin
        pages_nxt[stream][slot] = spare_now;
        held_nxt[stream][slot]  = 1'b1;
        spare_valid_nxt[stream] = 1'b0;
      end
      if (drop) begin
        ret_nxt[stream][PRACH_PAGES-1:0] = ret_nxt[stream][PRACH_PAGES-1:0] | held_r[stream];
        held_nxt[stream] = '0;
        want_nxt[stream] = 1'b0;
      end
      // The next part of this repetition, or the first of the next one
      if (pos[7:0] == WANT_AT && !spare_valid_nxt[stream]) begin
        if ((slot != SLOT_W'(PRACH_PAGES - 1) && !lost_now) ||
            (slot == SLOT_W'(PRACH_PAGES - 1) && two_reps && !rep)) begin
          want_nxt[stream] = 1'b1;
        end
      end
      if (last) begin
        pend_nxt[stream] = 1'b1;
      end
    end

    // The job takes the repetition's pages with it
    if (job_load) begin
      held_nxt[job_stream] = '0;
      pend_nxt[job_stream] = 1'b0;
    end

    // A flush gives back every page the unit holds
    if (i_flush) begin
      for (int st = 0; st < N_STREAM; st++) begin
        ret_nxt[st] = ret_nxt[st] | {spare_valid_r[st], held_r[st]};
      end
      lost_nxt        = '0;
      held_nxt        = '0;
      spare_valid_nxt = '0;
      want_nxt        = '0;
      pend_nxt        = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r         <= '0;
      lost_r        <= '0;
      held_r        <= '0;
      spare_valid_r <= '0;
      want_r        <= '0;
      ret_r         <= '0;
      pend_r        <= '0;
    end else begin
      cnt_r         <= cnt_nxt;
      lost_r        <= lost_nxt;
      held_r        <= held_nxt;
      spare_valid_r <= spare_valid_nxt;
      want_r        <= want_nxt;
      ret_r         <= ret_nxt;
      pend_r        <= pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pages_r <= pages_nxt;
    spare_r <= spare_nxt;
  end

  // EVENTS AND BUSY
  logic overrun_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= 1'b0;
      busy_r    <= 1'b0;
    end else begin
      overrun_r <= drop && !i_flush;
      busy_r    <= (held_r != '0) || (spare_valid_r != '0) || (ret_r != '0) || ret_valid_r ||
          (fifo_cnt_r != '0) || out_valid_r || job_valid_r || (pend_r != '0);
    end
  end

  assign o_overrun = overrun_r;
  assign o_busy    = busy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> i_page_ready)
  else $error("tba_prach_cap: take without a ready page");

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (fifo_cnt_r <= (FIFO_W + 1)'(1)))
  else $error("tba_prach_cap: sample behind two waiting writes");

  a_rep_start_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_smp_valid && rep_start) |-> (held_r[stream] == '0) && !pend_r[stream])
  else $error("tba_prach_cap: stream %0d repetition starts while the last one holds pages", stream);

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write && part_start) |-> !held_r[stream][slot] && !ret_r[stream][{1'b0, slot}])
  else $error("tba_prach_cap: stream %0d page slot %0d reused while it holds a page", stream, slot);

  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(o_ret_page)))
  else $error("tba_prach_cap: return withdrawn before it was taken");

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pool_we && !i_pool_wready && !i_flush) |=> (o_pool_we && $stable(o_pool_page) &&
    $stable(o_pool_addr) && $stable(o_pool_wdata)))
  else $error("tba_prach_cap: pool write withdrawn before it was taken");

  a_job_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_load && out_r.we) |-> (held_r[job_stream] == '1))
  else $error("tba_prach_cap: stream %0d job without all four pages", job_stream);

  for (genvar st = 0; st < N_STREAM; st++) begin : g_spare_check
    a_spare_not_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(spare_valid_r[st] && ret_r[st][SPARE]))
    else $error("tba_prach_cap: stream %0d spare taken while its return is owed", st);
  end

  // Every page the unit holds sits in one place only
  function automatic logic pages_distinct();
    logic [RX_N_PAGE-1:0] seen;
    seen = '0;
    for (int st = 0; st < N_STREAM; st++) begin
      for (int sl = 0; sl < N_SLOT; sl++) begin
        logic [RX_PAGE_W-1:0] page;
        logic                 has;
        has  = (sl == SPARE) ? (spare_valid_r[st] || ret_r[st][sl]) : (held_r[st][sl] || ret_r[st][sl]);
        page = (sl == SPARE) ? spare_r[st] : pages_r[st][sl];
        if (has) begin
          if (32'(page) >= RX_N_PAGE || seen[page]) return 1'b0;
          seen[page] = 1'b1;
        end
      end
    end
    if (ret_valid_r) begin
      if (32'(ret_page_r) >= RX_N_PAGE || seen[ret_page_r]) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic census_ok;
  always_comb census_ok = pages_distinct();

  a_unit_census :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) census_ok)
  else $error("tba_prach_cap: a page is held twice inside the unit");

  c_drop : cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);
  c_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_pool_we && !i_pool_wready);
`endif

endmodule
