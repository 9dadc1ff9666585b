// PRACH capture: writes each repetition's 1,024 samples of a stream into four pool pages and issues its job.
module tba_prach_cap
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    // records of the carriers' running occasions
    input  prach_rec_t [                   N_CAR-1:0] i_rec,
    // a stream starts an occasion, or comes near its first sample
    input  logic                                      i_open,
    input  logic                                      i_want_first,
    input  logic       [                STREAM_W-1:0] i_stream,
    // capture samples, in order per stream
    input  logic                                      i_smp_valid,
    input  logic       [                STREAM_W-1:0] i_smp_stream,
    input  cplx16_t                                   i_smp_iq,
    // free entries of the PRACH job queue
    input  logic       [$clog2(RX_PRACH_QUEUE+1)-1:0] i_prach_room,
    // page takes
    output logic                                      o_take,
    input  logic                                      i_page_ready,
    input  logic       [               RX_PAGE_W-1:0] i_page,
    // page returns of dropped captures and of a flush
    output logic                                      o_ret_valid,
    output logic       [               RX_PAGE_W-1:0] o_ret_page,
    input  logic                                      i_ret_ready,
    // pool writes
    output logic                                      o_pool_we,
    output logic       [               RX_PAGE_W-1:0] o_pool_page,
    output logic       [                         7:0] o_pool_addr,
    output cplx16_t                                   o_pool_wdata,
    input  logic                                      i_pool_wready,
    // finished repetitions
    output logic                                      o_job_valid,
    output rx_job_t                                   o_job,
    output logic                                      o_done,         // a stream's last job left
    output logic       [                STREAM_W-1:0] o_done_stream,
    output logic                                      o_overrun,
    output logic                                      o_busy
);

  localparam int unsigned SEQ_LEN = 1024;
  localparam int unsigned CNT_W = 11;  // repetition and sample
  localparam int unsigned SLOT_W = $clog2(PRACH_PAGES);
  localparam int unsigned PREFETCH = 8;  // samples ahead of a page's first sample
  localparam logic [7:0] WANT_AT = 8'(PAGE_WORDS - PREFETCH);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);
  localparam int unsigned ROOM_W = $clog2(RX_PRACH_QUEUE + 1);
  localparam int unsigned N_REP = 2;

  // Pool write, or the end of a repetition whose capture was dropped or refused
  typedef struct packed {
    logic                 we;
    logic                 last;       // last sample of a repetition: a job follows
    logic                 refused;    // the repetition gives no job
    logic                 final_rep;
    logic                 rep;
    logic [STREAM_W-1:0]  stream;
    logic [RX_PAGE_W-1:0] page;
    logic [7:0]           addr;
    cplx16_t              data;
  } entry_t;

  // STREAM STATE
  logic   [ N_STREAM-1:0][CNT_W-1:0] cnt_r;
  logic   [ N_STREAM-1:0]            pend_r;  // a job waits behind its last write
  logic   [ N_STREAM-1:0]            refused_r;  // the running repetition is refused

  logic   [ N_STREAM-1:0][CNT_W-1:0] cnt_nxt;
  logic   [ N_STREAM-1:0]            pend_nxt;
  logic   [ N_STREAM-1:0]            refused_nxt;

  // SAMPLE
  logic   [ STREAM_W-1:0]            stream;
  logic   [          2:0]            format;
  logic                              two_reps;
  logic   [    CNT_W-1:0]            cnt;
  logic                              car;
  logic   [          1:0]            ant;
  logic                              rep;
  logic   [          9:0]            pos;
  logic   [   SLOT_W-1:0]            slot;
  logic                              rep_start;
  logic                              refused;
  logic                              capture;
  logic                              write;
  logic   [RX_PAGE_W-1:0]            write_page;
  logic                              drop;
  logic                              last;
  logic                              final_rep;
  entry_t                            entry;

  assign stream    = i_smp_stream;
  assign format    = i_rec[stream_car(stream)].cfg.format;
  assign two_reps  = (format == 3'd2) || (format == 3'd3);
  assign cnt       = cnt_r[stream];
  assign car       = stream_car(stream);
  assign ant       = stream_ant(stream);
  assign rep       = cnt[CNT_W-1];
  assign pos       = cnt[9:0];
  assign slot      = pos[9:8];
  assign last      = (pos == 10'(SEQ_LEN - 1));
  assign final_rep = last && (rep == two_reps);

  // ADMISSION
  // The first stream of a carrier to ask for the first page of a repetition
  // decides for the carrier's four streams: the repetition needs room for
  // four jobs in the PRACH queue beside the jobs promised to repetitions
  // admitted before. Each stream takes the decision at the repetition's
  // first sample. A refused repetition takes no page, writes nothing and
  // gives no job, but its samples still run through, so that the stream
  // keeps its place and its occasion ends as usual.
  logic [ N_CAR-1:0][N_REP-1:0][N_ANT-1:0] waiting_r;  // decided, first sample not yet reached
  logic [ N_CAR-1:0][N_REP-1:0]            admitted_r;
  logic [ N_CAR-1:0][N_REP-1:0][N_ANT-1:0] waiting_nxt;
  logic [ N_CAR-1:0][N_REP-1:0]            admitted_nxt;
  logic [ROOM_W-1:0]                       promised_r;
  logic [ROOM_W-1:0]                       promised_nxt;
  logic                                    pushed_r;

  logic                                    first_car;
  logic                                    first_new;
  logic                                    first_admit;
  logic                                    first_go;
  logic                                    next_ask;
  logic                                    next_new;
  logic                                    next_admit;
  logic                                    next_go;
  logic [  ROOM_W:0]                       need_first;
  logic [  ROOM_W:0]                       need_next;

  // Repetition 0: the stream's first-page request of its occasion
  assign first_car = stream_car(i_stream);
  assign first_new = i_want_first && !i_flush && (waiting_r[first_car][0] == '0);
  assign need_first = {1'b0, promised_r} + (ROOM_W + 1)'(N_ANT);
  assign first_admit = first_new && ({1'b0, i_prach_room} >= need_first);
  assign first_go = i_want_first && (first_admit || (!first_new && admitted_r[first_car][0]));

  // Repetition 1: the request for its first page near the end of repetition 0
  assign next_ask   = i_smp_valid && !i_flush && (pos[7:0] == WANT_AT) &&
      (slot == SLOT_W'(PRACH_PAGES - 1)) && two_reps && !rep;
  assign next_new = next_ask && (waiting_r[car][1] == '0);
  assign need_next = need_first + (first_admit ? (ROOM_W + 1)'(N_ANT) : '0);
  assign next_admit = next_new && ({1'b0, i_prach_room} >= need_next);
  assign next_go = next_ask && (next_admit || (!next_new && admitted_r[car][1]));

  assign rep_start = i_smp_valid && (pos == '0);
  assign refused   = rep_start ? !(waiting_r[car][rep][ant] && admitted_r[car][rep]) :
      refused_r[stream];
  assign capture = i_smp_valid && !refused;

  always_comb begin
    entry           = '0;
    entry.we        = write;
    entry.last      = last;
    entry.refused   = refused;
    entry.final_rep = final_rep;
    entry.rep       = rep;
    entry.stream    = stream;
    entry.page      = write_page;
    entry.addr      = pos[7:0];
    entry.data      = i_smp_iq;
  end

  // WRITE QUEUE
  // Format 4 samples arrive at most one every other cycle, a decimator output
  // at most one every 34 cycles, and the port takes a write in at least one
  // cycle of two, so a sample never finds more than one entry waiting
  // (assertion below). An entry that finds the queue empty and the output
  // register free goes straight to that register, which saves the cycle a
  // format 4 job needs to meet its latency.
  entry_t [FIFO_DEPTH-1:0] fifo_r;
  logic   [    FIFO_W-1:0] fifo_rd_r;
  logic   [    FIFO_W-1:0] fifo_wr_r;
  logic   [      FIFO_W:0] fifo_cnt_r;
  logic                    arrive;
  logic                    out_free;
  logic                    bypass;
  logic                    push;
  logic                    pop;
  logic                    out_valid_r;
  entry_t                  out_r;
  logic                    out_taken;

  assign arrive    = i_smp_valid && !i_flush && (write || last);
  assign out_taken = out_valid_r && (!out_r.we || i_pool_wready);
  assign out_free  = !out_valid_r || out_taken;
  assign bypass    = arrive && (fifo_cnt_r == '0) && out_free;
  assign push      = arrive && !bypass;
  assign pop       = (fifo_cnt_r != '0) && out_free && !i_flush;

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
      out_valid_r <= pop || bypass || (out_valid_r && !out_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[fifo_wr_r] <= entry;
    end
    if (pop) begin
      out_r <= fifo_r[fifo_rd_r];
    end else if (bypass) begin
      out_r <= entry;
    end
  end

  assign o_pool_we    = i_rst_n && out_valid_r && out_r.we;
  assign o_pool_page  = out_r.page;
  assign o_pool_addr  = out_r.addr;
  assign o_pool_wdata = out_r.data;

  // JOBS
  // A repetition's job leaves in the cycle after its last write is taken.
  logic                   job_load;
  logic    [STREAM_W-1:0] job_stream;
  logic                   job_valid_r;
  rx_job_t                job_r;
  logic                   done_r;
  logic    [STREAM_W-1:0] done_stream_r;

  assign job_load   = out_taken && out_r.last && !i_flush;
  assign job_stream = out_r.stream;

  // A refused repetition ends its stream's occasion like any other, without a job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      job_valid_r <= job_load && !out_r.refused;
      done_r      <= job_load && out_r.final_rep;
    end
  end

  logic          job_car;
  rx_page_list_t job_pages;

  assign job_car = stream_car(job_stream);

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

  // PAGES
  // A stream near its first sample asks for the first page, and a sample
  // for the next part of its repetition or the first of the next one.
  logic [N_STREAM-1:0] want;
  logic                pages_busy;

  always_comb begin
    want = '0;
    if (first_go) begin
      want[i_stream] = 1'b1;
    end
    if (i_smp_valid && pos[7:0] == WANT_AT && slot != SLOT_W'(PRACH_PAGES - 1) && write) begin
      want[stream] = 1'b1;
    end
    if (next_go) begin
      want[stream] = 1'b1;
    end
  end

  // The job takes the repetition's pages with it
  tba_rx_pages #(
      .PAGES(PRACH_PAGES)
  ) u_pages (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .o_take       (o_take),
      .i_page_ready (i_page_ready),
      .i_page       (i_page),
      .o_ret_valid  (o_ret_valid),
      .o_ret_page   (o_ret_page),
      .i_ret_ready  (i_ret_ready),
      .i_want       (want),
      .i_valid      (capture),
      .i_stream     (stream),
      .i_pos        (pos),
      .o_write      (write),
      .o_write_page (write_page),
      .o_drop       (drop),
      .i_done       (job_load && !out_r.refused),
      .i_done_stream(job_stream),
      .i_done_keep  (out_r.we),
      .o_done_pages (job_pages),
      .o_busy       (pages_busy)
  );

  // NEXT STATE
  always_comb begin
    cnt_nxt      = cnt_r;
    pend_nxt     = pend_r;
    refused_nxt  = refused_r;
    waiting_nxt  = waiting_r;
    admitted_nxt = admitted_r;
    promised_nxt = promised_r - ROOM_W'(pushed_r);

    if (first_new) begin
      waiting_nxt[first_car][0]  = '1;
      admitted_nxt[first_car][0] = first_admit;
    end
    if (next_new) begin
      waiting_nxt[car][1]  = '1;
      admitted_nxt[car][1] = next_admit;
    end
    if (first_admit || next_admit) begin
      promised_nxt = promised_nxt + ((first_admit && next_admit) ? ROOM_W'(2 * N_ANT) : ROOM_W'(N_ANT));
    end

    if (rep_start) begin
      waiting_nxt[car][rep][ant] = 1'b0;
      refused_nxt[stream] = refused;
    end

    if (i_open) begin
      cnt_nxt[i_stream] = '0;
    end

    if (i_smp_valid) begin
      cnt_nxt[stream] = cnt + 1'b1;
      if (last) begin
        pend_nxt[stream] = 1'b1;
      end
    end

    if (job_load) begin
      pend_nxt[job_stream] = 1'b0;
    end

    // A job that leaves in the first cycle of a flush keeps its entry until
    // the room shows it
    if (i_flush) begin
      pend_nxt     = '0;
      refused_nxt  = '0;
      waiting_nxt  = '0;
      admitted_nxt = '0;
      promised_nxt = ROOM_W'(job_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r      <= '0;
      pend_r     <= '0;
      refused_r  <= '0;
      waiting_r  <= '0;
      admitted_r <= '0;
      promised_r <= '0;
      pushed_r   <= 1'b0;
    end else begin
      cnt_r      <= cnt_nxt;
      pend_r     <= pend_nxt;
      refused_r  <= refused_nxt;
      waiting_r  <= waiting_nxt;
      admitted_r <= admitted_nxt;
      promised_r <= promised_nxt;
      pushed_r   <= job_valid_r;
    end
  end

  // EVENTS AND BUSY
  logic overrun_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= 1'b0;
      busy_r    <= 1'b0;
    end else begin
      overrun_r <= (drop || (rep_start && refused)) && !i_flush;
      busy_r    <= pages_busy || (fifo_cnt_r != '0) || out_valid_r || job_valid_r || (pend_r != '0);
    end
  end

  assign o_overrun = overrun_r;
  assign o_busy    = busy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (fifo_cnt_r <= (FIFO_W + 1)'(1)))
  else $error("tba_prach_cap: sample behind two waiting writes");

  a_rep_start_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_smp_valid && pos == '0) |-> !pend_r[stream])
  else $error("tba_prach_cap: stream %0d repetition starts while the last one's job waits", stream);

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pool_we && !i_pool_wready && !i_flush) |=> (o_pool_we && $stable(
      o_pool_page
  ) && $stable(
      o_pool_addr
  ) && $stable(
      o_pool_wdata
  )))
  else $error("tba_prach_cap: pool write withdrawn before it was taken");

  a_rep_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rep_start && !i_flush) |-> waiting_r[car][rep][ant])
  else
    $error(
        "tba_prach_cap: stream %0d repetition %0d starts before it was admitted or refused",
        stream,
        rep
    );

  a_promise_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) promised_r <= i_prach_room)
  else $error("tba_prach_cap: %0d job entries promised with %0d free", promised_r, i_prach_room);

  a_promise_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pushed_r |-> (promised_r != '0))
  else $error("tba_prach_cap: job pushed without a promised entry");

  c_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_pool_we && !i_pool_wready);
  c_bypass_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bypass && out_valid_r);
  c_refuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (first_new && !first_admit) || (next_new && !next_admit));
  c_two_decisions :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first_new && next_new);
`endif

endmodule
