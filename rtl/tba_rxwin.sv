// FFT window unit: cuts each uplink symbol's 2048-sample window of every stream into pool pages.
module tba_rxwin
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    // down-converted streams and symbol records
    input  rx_beat_t                 i_beat,
    input  logic                     i_rec_valid,
    input  rx_rec_t                  i_rec,
    // page takes
    output logic                     o_take,
    input  logic                     i_page_ready,
    input  logic     [RX_PAGE_W-1:0] i_page,
    // page returns of dropped windows and of a flush
    output logic                     o_ret_valid,
    output logic     [RX_PAGE_W-1:0] o_ret_page,
    input  logic                     i_ret_ready,
    // pool writes
    output logic                     o_pool_we,
    output logic     [RX_PAGE_W-1:0] o_pool_page,
    output logic     [          7:0] o_pool_addr,
    output cplx16_t                  o_pool_wdata,
    // finished windows
    output logic                     o_job_valid,
    output rx_job_t                  o_job,
    output logic                     o_busy,
    output rx_evt_t                  o_evt
);

  // A stream asks for the page of its next window part this many samples
  // before the part starts, so at most one page per stream waits unused.
  localparam int unsigned PREFETCH = 16;
  localparam int unsigned SLOT_W = $clog2(PAGES_PER_SYM);
  localparam int unsigned DIST_W = TS_IDX_W + 1;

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

  assign rec_full = rec_wait_r[rec_in_r.car][rec_wr_r[rec_in_r.car]] != '0;

  always_ff @(posedge i_clk) begin
    if (rec_valid_r && !flush_r && !rec_full) begin
      rec_r[rec_in_r.car][rec_wr_r[rec_in_r.car]] <= rec_in_r;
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
  assign in_win = beat_r.valid && !flush_r && (start || open_r[stream]);
  assign pos = start ? '0 : pos_r[stream];
  assign close = in_win && (pos == NFFT_W'(NFFT - 1));
  assign arm_check = beat_r.valid && !flush_r && !in_win && rec_waiting && count_ok;

  // WINDOW START ARMING
  // The distance to the window start is registered before its compare, so
  // no stage holds a subtract and a compare. A stream's next beat is at
  // least two cycles later, so the armed request is never late for it.
  logic                arm_valid_r;
  logic [STREAM_W-1:0] arm_stream_r;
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
    arm_dist_r   <= {1'b0, rec.win_start} - {1'b0, idx};
  end

  assign arm_near = arm_valid_r && !flush_r && !arm_dist_r[DIST_W-1] && (arm_dist_r != '0)
      && (arm_dist_r <= DIST_W'(PREFETCH));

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
    if (arm_near) begin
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

  // NEXT STATE
  always_comb begin
    count_ok_nxt = count_ok_r;
    next_idx_nxt = next_idx_r;
    open_nxt     = open_r;
    pos_nxt      = pos_r;
    ptr_nxt      = ptr_r;
    rec_wait_nxt = rec_wait_r;
    rec_wr_nxt   = rec_wr_r;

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

    if (rec_valid_r && !flush_r && !rec_full) begin
      rec_wait_nxt[rec_in_r.car][rec_wr_r[rec_in_r.car]] = '1;
      rec_wr_nxt[rec_in_r.car] = !rec_wr_r[rec_in_r.car];
    end

    // A flush forgets the records
    if (flush_r) begin
      count_ok_nxt = '0;
      open_nxt     = '0;
      ptr_nxt      = '0;
      rec_wait_nxt = '0;
      rec_wr_nxt   = '0;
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
    end else begin
      count_ok_r <= count_ok_nxt;
      open_r     <= open_nxt;
      ptr_r      <= ptr_nxt;
      rec_wait_r <= rec_wait_nxt;
      rec_wr_r   <= rec_wr_nxt;
      pos_r      <= pos_nxt;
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
  logic    job_valid_r;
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
      evt_r.overrun <= drop;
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
      job_r.pages      <= done_pages;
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

`endif

endmodule
