// FFT window unit: cuts each uplink symbol's 2048-sample window of every stream into pool pages.
module tba_rxwin
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_flush,
    // down-converted streams and symbol records
    input  rx_beat_t                              i_beat,
    input  logic                                  i_rec_valid,
    input  rx_rec_t                               i_rec,
    // free entries of the symbol job queue
    input  logic     [$clog2(RX_SYM_QUEUE+1)-1:0] i_sym_room,
    // page takes
    output logic                                  o_take,
    input  logic                                  i_page_ready,
    input  logic     [             RX_PAGE_W-1:0] i_page,
    // page returns of dropped windows and of a flush
    output logic                                  o_ret_valid,
    output logic     [             RX_PAGE_W-1:0] o_ret_page,
    input  logic                                  i_ret_ready,
    // pool writes
    output logic                                  o_pool_we,
    output logic     [             RX_PAGE_W-1:0] o_pool_page,
    output logic     [                       7:0] o_pool_addr,
    output cplx16_t                               o_pool_wdata,
    // finished windows
    output logic                                  o_job_valid,
    output rx_job_t                               o_job,
    output logic                                  o_sym_tail,
    output logic                                  o_busy,
    output rx_evt_t                               o_evt
);

  // A stream asks for the page of its next window part this many samples
  // before the part starts, so at most one page per stream waits unused.
  localparam int unsigned PREFETCH = 16;
  localparam int unsigned SLOT_W = $clog2(PAGES_PER_SYM);
  localparam int unsigned DIST_W = TS_IDX_W + 1;
  localparam int unsigned ROOM_W = $clog2(RX_SYM_QUEUE + 1);

  // INPUT REGISTERS
  rx_beat_t beat_r;
  logic     rec_valid_r;
  rx_rec_t  rec_in_r;
  logic     flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r.valid <= 1'b0;
      rec_valid_r  <= 1'b0;
      flush_r      <= 1'b0;
    end else begin
      beat_r.valid <= i_beat.valid;
      rec_valid_r  <= i_rec_valid;
      flush_r      <= i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r.stream  <= i_beat.stream;
    beat_r.sof     <= i_beat.sof;
    beat_r.aligned <= i_beat.aligned;
    beat_r.iq      <= i_beat.iq;
    rec_in_r       <= i_rec;
  end

  // STREAM STATE
  logic [N_STREAM-1:0] count_ok_r;  // index counted from a frame start
  logic [N_STREAM-1:0][TS_IDX_W-1:0] next_idx_r;
  logic [N_STREAM-1:0] open_r;
  logic [N_STREAM-1:0][NFFT_W-1:0] pos_r;  // next window sample
  logic [N_STREAM-1:0] ptr_r;  // record entry of the next or open window

  logic [N_STREAM-1:0] count_ok_nxt;
  logic [N_STREAM-1:0][TS_IDX_W-1:0] next_idx_nxt;
  logic [N_STREAM-1:0] open_nxt;
  logic [N_STREAM-1:0][NFFT_W-1:0] pos_nxt;
  logic [N_STREAM-1:0] ptr_nxt;

  // RECORD QUEUES, two entries per carrier
  // An entry stays until each of its four streams has finished its window.
  rx_rec_t [N_CAR-1:0][1:0] rec_r;
  logic [N_CAR-1:0][1:0][N_ANT-1:0] rec_wait_r;
  logic [N_CAR-1:0] rec_wr_r;
  logic [N_CAR-1:0][1:0][N_ANT-1:0] rec_wait_nxt;
  logic [N_CAR-1:0] rec_wr_nxt;
  logic rec_full;

  // Parts whose pages will hold the packed bins, (12 N + 255) / 256
  logic [N_CAR-1:0][1:0][SLOT_W-1:0] rec_keep_r;
  logic [  NFFT_W-1:0]               rec_in_twelve_n;
  logic [  SLOT_W-1:0]               rec_in_keep;

  assign rec_in_twelve_n = (NFFT_W'(rec_in_r.n_rb) << 3) + (NFFT_W'(rec_in_r.n_rb) << 2);
  assign rec_in_keep     = SLOT_W'((rec_in_twelve_n + NFFT_W'(PAGE_WORDS - 1)) >> 8);

  // Admission of each record entry, decided once for the carrier's four streams
  logic [N_CAR-1:0][1:0] decided_r;
  logic [N_CAR-1:0][1:0] admitted_r;
  logic [N_CAR-1:0][1:0] decided_nxt;
  logic [N_CAR-1:0][1:0] admitted_nxt;

  assign rec_full = rec_wait_r[rec_in_r.car][rec_wr_r[rec_in_r.car]] != '0;

  always_ff @(posedge i_clk) begin
    if (rec_valid_r && !flush_r && !rec_full) begin
      rec_r[rec_in_r.car][rec_wr_r[rec_in_r.car]]    <= rec_in_r;
      rec_keep_r[rec_in_r.car][rec_wr_r[rec_in_r.car]] <= rec_in_keep;
    end
  end

  // BEAT
  logic    [STREAM_W-1:0] stream;
  logic                   carrier;
  logic    [         1:0] antenna;
  logic                   entry;
  rx_rec_t                rec;
  logic                   rec_waiting;
  logic                   count_ok;
  logic    [TS_IDX_W-1:0] idx;
  logic                   start;
  logic                   start_ok;
  logic                   start_new;
  logic                   refuse;
  logic                   in_win;
  logic    [  NFFT_W-1:0] pos;
  logic                   close;
  logic                   arm_check;

  assign stream = beat_r.stream;
  assign carrier = stream_car(stream);
  assign antenna = stream_ant(stream);
  assign entry = ptr_r[stream];
  assign rec = rec_r[carrier][entry];

  assign rec_waiting = rec_wait_r[carrier][entry][antenna] && !open_r[stream];
  assign count_ok = beat_r.aligned && (beat_r.sof || count_ok_r[stream]);
  assign idx = beat_r.sof ? '0 : next_idx_r[stream];
  assign start = count_ok && rec_waiting && (idx == rec.win_start);
  assign start_ok = beat_r.valid && !flush_r && start;
  assign start_new = start_ok && !decided_r[carrier][entry];
  assign refuse = start_ok && !(decided_r[carrier][entry] && admitted_r[carrier][entry]);
  assign in_win = beat_r.valid && !flush_r && ((start && !refuse) || open_r[stream]);
  assign pos = start ? '0 : pos_r[stream];
  assign close = in_win && (pos == NFFT_W'(NFFT - 1));
  assign arm_check = beat_r.valid && !flush_r && !in_win && rec_waiting && count_ok;

  // WINDOW START ARMING
  // The distance to the window start is registered before its compare, so
  // no stage holds a subtract and a compare. A stream's next beat is at
  // least two cycles later, so the armed request is never late for it.
  logic                arm_valid_r;
  logic [STREAM_W-1:0] arm_stream_r;
  logic                arm_entry_r;
  logic [  DIST_W-1:0] arm_dist_r;
  logic                arm_near;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_valid_r <= 1'b0;
    end else begin
      arm_valid_r <= arm_check;
    end
  end

  always_ff @(posedge i_clk) begin
    arm_stream_r <= stream;
    arm_entry_r  <= entry;
    arm_dist_r   <= {1'b0, rec.win_start} - {1'b0, idx};
  end

  assign arm_near = arm_valid_r && !flush_r && !arm_dist_r[DIST_W-1] && (arm_dist_r != '0)
      && (arm_dist_r <= DIST_W'(PREFETCH));

  // ADMISSION
  // The first stream of a record to come near its window decides for the
  // whole carrier: the record needs room for its four jobs in the symbol
  // queue beside the jobs promised to records admitted before it. A record
  // that is refused takes no page and gives no job on any stream.
  logic              arm_car;
  logic              arm_decide;
  logic              room_ok;
  logic              arm_admit;
  logic              arm_go;
  logic [ROOM_W-1:0] promised_r;
  logic [ROOM_W-1:0] promised_nxt;
  logic              pushed_r;
  logic              job_valid_r;

  assign arm_car = stream_car(arm_stream_r);
  assign room_ok = {1'b0, i_sym_room} >= ({1'b0, promised_r} + (ROOM_W + 1)'(N_ANT));

  // A start that finds its record undecided refuses it, also against an arm
  // of the same record in that cycle
  assign arm_decide = arm_near && !decided_r[arm_car][arm_entry_r]
      && !(start_new && (carrier == arm_car) && (entry == arm_entry_r));
  assign arm_admit = arm_decide && room_ok;
  assign arm_go = arm_near && (arm_admit
      || (decided_r[arm_car][arm_entry_r] && admitted_r[arm_car][arm_entry_r]));

  // PAGES
  // A window asks for the page of its next part, and a stream near its
  // window start for the first page.
  logic          [ N_STREAM-1:0] want;
  logic                          write;
  logic          [RX_PAGE_W-1:0] write_page;
  logic                          drop;
  rx_page_list_t                 done_pages;
  logic                          pages_busy;

  always_comb begin
    want = '0;
    if (write && pos[7:0] == 8'(PAGE_WORDS - PREFETCH)
        && pos[NFFT_W-1:8] != SLOT_W'(PAGES_PER_SYM - 1)) begin
      want[stream] = 1'b1;
    end
    if (arm_go) begin
      want[arm_stream_r] = 1'b1;
    end
  end

  tba_rx_pages #(
      .PAGES(PAGES_PER_SYM)
  ) u_pages (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush_r),
      .o_take       (o_take),
      .i_page_ready (i_page_ready),
      .i_page       (i_page),
      .o_ret_valid  (o_ret_valid),
      .o_ret_page   (o_ret_page),
      .i_ret_ready  (i_ret_ready),
      .i_want       (want),
      .i_valid      (in_win),
      .i_stream     (stream),
      .i_pos        (pos),
      .o_write      (write),
      .o_write_page (write_page),
      .o_drop       (drop),
      .i_done       (close),
      .i_done_stream(stream),
      .i_done_keep  (write),
      .o_done_pages (done_pages),
      .o_busy       (pages_busy)
  );

  // WINDOW TAILS
  // A stream is in its tail from window sample NFFT - RX_PRACH_HOLD to its
  // last one. No PRACH job may start then, because it would still hold the
  // FFT's input when the symbol jobs arrive, and they would keep their pages
  // 2,048 cycles longer.
  logic [N_STREAM-1:0] tail_r;
  logic                tail_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r     <= '0;
      tail_any_r <= 1'b0;
    end else begin
      if (flush_r) begin
        tail_r <= '0;
      end else if (in_win && pos == NFFT_W'(NFFT - RX_PRACH_HOLD)) begin
        tail_r[stream] <= 1'b1;
      end else if (close) begin
        tail_r[stream] <= 1'b0;
      end
      tail_any_r <= (tail_r != '0);
    end
  end

  assign o_sym_tail = tail_any_r;

  // JOB PAGE LIST
  // The job lists the pages of its last K parts first and then parts 0 to
  // 7 - K, K being the pages of packed bins. The FFT writes the bins into the
  // first K pages of the list and reads the other parts first, so it returns
  // their pages after 256, 512 and 768 reads at 100 RBs instead of at the
  // end of the window.
  function automatic rx_page_list_t rotate_pages(input rx_page_list_t parts,
                                                 input logic [SLOT_W-1:0] keep);
    rx_page_list_t pages;
    for (int slot = 0; slot < PAGES_PER_SYM; slot++) begin
      pages[slot] = parts[SLOT_W'(slot)-keep];
    end
    return pages;
  endfunction

  // NEXT STATE
  always_comb begin
    count_ok_nxt = count_ok_r;
    next_idx_nxt = next_idx_r;
    open_nxt     = open_r;
    pos_nxt      = pos_r;
    ptr_nxt      = ptr_r;
    rec_wait_nxt = rec_wait_r;
    rec_wr_nxt   = rec_wr_r;
    decided_nxt  = decided_r;
    admitted_nxt = admitted_r;
    promised_nxt = promised_r - ROOM_W'(pushed_r);

    if (beat_r.valid && !flush_r) begin
      count_ok_nxt[stream] = count_ok;
      next_idx_nxt[stream] = idx + 1'b1;
    end

    if (in_win) begin
      pos_nxt[stream]  = pos + 1'b1;
      open_nxt[stream] = 1'b1;
      if (close) begin
        open_nxt[stream] = 1'b0;
        ptr_nxt[stream] = !entry;
        rec_wait_nxt[carrier][entry][antenna] = 1'b0;
      end
    end

    // A refused stream passes its window start and moves to the next record
    if (refuse) begin
      ptr_nxt[stream] = !entry;
      rec_wait_nxt[carrier][entry][antenna] = 1'b0;
    end

    if (rec_valid_r && !flush_r && !rec_full) begin
      rec_wait_nxt[rec_in_r.car][rec_wr_r[rec_in_r.car]] = '1;
      rec_wr_nxt[rec_in_r.car] = !rec_wr_r[rec_in_r.car];
      decided_nxt[rec_in_r.car][rec_wr_r[rec_in_r.car]] = 1'b0;
      admitted_nxt[rec_in_r.car][rec_wr_r[rec_in_r.car]] = 1'b0;
    end

    if (arm_decide) begin
      decided_nxt[arm_car][arm_entry_r]  = 1'b1;
      admitted_nxt[arm_car][arm_entry_r] = room_ok;
    end
    if (start_new) begin
      decided_nxt[carrier][entry] = 1'b1;
    end
    if (arm_admit) begin
      promised_nxt = promised_nxt + ROOM_W'(N_ANT);
    end

    // A flush forgets the records and their promises. A job pushed in its
    // first cycle keeps its entry until the room shows it.
    if (flush_r) begin
      count_ok_nxt = '0;
      open_nxt     = '0;
      ptr_nxt      = '0;
      rec_wait_nxt = '0;
      rec_wr_nxt   = '0;
      decided_nxt  = '0;
      admitted_nxt = '0;
      promised_nxt = ROOM_W'(job_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_ok_r <= '0;
      open_r     <= '0;
      ptr_r      <= '0;
      rec_wait_r <= '0;
      rec_wr_r   <= '0;
      pos_r      <= '0;
      decided_r  <= '0;
      admitted_r <= '0;
      promised_r <= '0;
      pushed_r   <= 1'b0;
    end else begin
      count_ok_r <= count_ok_nxt;
      open_r     <= open_nxt;
      ptr_r      <= ptr_nxt;
      rec_wait_r <= rec_wait_nxt;
      rec_wr_r   <= rec_wr_nxt;
      pos_r      <= pos_nxt;
      decided_r  <= decided_nxt;
      admitted_r <= admitted_nxt;
      promised_r <= promised_nxt;
      pushed_r   <= job_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    next_idx_r <= next_idx_nxt;
  end

  // OUTPUTS
  logic    pool_we_r;
  logic [RX_PAGE_W-1:0] pool_page_r;
  logic [7:0] pool_addr_r;
  cplx16_t pool_wdata_r;
  rx_job_t job_r;
  rx_evt_t evt_r;
  logic    busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_we_r   <= 1'b0;
      job_valid_r <= 1'b0;
      evt_r       <= '0;
      busy_r      <= 1'b0;
    end else begin
      pool_we_r     <= write;
      job_valid_r   <= close;
      evt_r         <= '0;
      evt_r.overrun <= drop || refuse;
      busy_r        <= (open_r != '0) || pages_busy || job_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pool_page_r  <= write_page;
    pool_addr_r  <= pos[7:0];
    pool_wdata_r <= beat_r.iq;
    if (close) begin
      job_r            <= '0;
      job_r.lost       <= !write;
      job_r.stream     <= stream;
      job_r.sfn        <= rec.sfn;
      job_r.subframe   <= rec.subframe;
      job_r.symbol     <= rec.symbol;
      job_r.cp_ext     <= rec.cp_ext;
      job_r.n_rb       <= rec.n_rb;
      job_r.comp       <= rec.comp;
      job_r.fft_shift  <= rec.fft_shift;
      job_r.last_of_sf <= rec.last_of_sf;
      job_r.pages      <= rotate_pages(done_pages, rec_keep_r[carrier][entry]);
    end
  end

  assign o_pool_we    = pool_we_r;
  assign o_pool_page  = pool_page_r;
  assign o_pool_addr  = pool_addr_r;
  assign o_pool_wdata = pool_wdata_r;
  assign o_job_valid  = job_valid_r;
  assign o_job        = job_r;
  assign o_evt        = evt_r;
  assign o_busy       = busy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_valid_r && !flush_r) |-> !rec_full)
  else $error("tba_rxwin: third waiting record of carrier %0d dropped", $sampled(rec_in_r.car));

  a_rec_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> (rec.car == carrier))
  else $error("tba_rxwin: record of the other carrier in carrier %0d's queue", $sampled(carrier));

  a_no_sof_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_r.valid && !flush_r && open_r[stream]) |-> !beat_r.sof)
  else $error("tba_rxwin: stream %0d window runs across a frame start", $sampled(stream));

  a_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_beat.valid && beat_r.valid) |-> (i_beat.stream != beat_r.stream))
  else $error("tba_rxwin: stream %0d beats in two consecutive cycles", $sampled(i_beat.stream));

  a_start_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_ok |-> decided_r[carrier][entry])
  else
    $error(
        "tba_rxwin: stream %0d window starts before its record was admitted or refused",
        $sampled(
            stream
        )
    );

  a_promise_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) promised_r <= i_sym_room)
  else
    $error(
        "tba_rxwin: %0d job entries promised with %0d free",
        $sampled(
            promised_r
        ),
        $sampled(
            i_sym_room
        )
    );

  a_promise_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pushed_r |-> (promised_r != '0))
  else $error("tba_rxwin: job pushed without a promised entry");

  c_refuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) arm_decide && !room_ok);
  c_refuse_beside_promise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) arm_decide && !room_ok && promised_r != '0);

`endif

endmodule
