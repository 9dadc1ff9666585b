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
  localparam int unsigned N_SLOT = PAGES_PER_SYM + 1;  // window pages and the spare
  localparam int unsigned SPARE = PAGES_PER_SYM;
  localparam int unsigned DIST_W = TS_IDX_W + 1;

  typedef logic [PAGES_PER_SYM-1:0][RX_PAGE_W-1:0] slot_pages_t;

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
  logic [N_STREAM-1:0] lost_r;
  logic [N_STREAM-1:0][NFFT_W-1:0] pos_r;  // next window sample
  slot_pages_t [N_STREAM-1:0] pages_r;
  logic [N_STREAM-1:0][PAGES_PER_SYM-1:0] held_r;  // slots holding pages of the open window
  logic [N_STREAM-1:0][RX_PAGE_W-1:0] spare_r;
  logic [N_STREAM-1:0] spare_valid_r;
  logic [N_STREAM-1:0] want_r;
  logic [N_STREAM-1:0][N_SLOT-1:0] ret_r;  // slots owing a return
  logic [N_STREAM-1:0] ptr_r;  // record entry of the next or open window

  logic [N_STREAM-1:0] count_ok_nxt;
  logic [N_STREAM-1:0][TS_IDX_W-1:0] next_idx_nxt;
  logic [N_STREAM-1:0] open_nxt;
  logic [N_STREAM-1:0] lost_nxt;
  logic [N_STREAM-1:0][NFFT_W-1:0] pos_nxt;
  slot_pages_t [N_STREAM-1:0] pages_nxt;
  logic [N_STREAM-1:0][PAGES_PER_SYM-1:0] held_nxt;
  logic [N_STREAM-1:0][RX_PAGE_W-1:0] spare_nxt;
  logic [N_STREAM-1:0] spare_valid_nxt;
  logic [N_STREAM-1:0] want_nxt;
  logic [N_STREAM-1:0][N_SLOT-1:0] ret_nxt;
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
      if (take_req[STREAM_W'(32'(take_rr_r)+off)]) begin
        take_any    = 1'b1;
        take_stream = STREAM_W'(32'(take_rr_r) + off);
      end
    end
  end

  assign take   = i_page_ready && take_any && !flush_r;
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
  logic [ N_STREAM-1:0]                stream_owes;
  logic [ N_STREAM-1:0][     SLOT_W:0] owed_slot;
  logic [ N_STREAM-1:0][RX_PAGE_W-1:0] owed_page;
  logic                                ret_any;
  logic [ STREAM_W-1:0]                ret_stream;
  logic                                ret_load;
  logic [ N_STREAM-1:0][   N_SLOT-1:0] ret_taken;
  logic                                ret_valid_r;
  logic [RX_PAGE_W-1:0]                ret_page_r;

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

  assign o_ret_valid = ret_valid_r;
  assign o_ret_page  = ret_page_r;

  // BEAT
  logic    [ STREAM_W-1:0] stream;
  logic                    carrier;
  logic    [          1:0] antenna;
  logic                    entry;
  rx_rec_t                 rec;
  logic                    rec_waiting;
  logic                    count_ok;
  logic    [ TS_IDX_W-1:0] idx;
  logic                    start;
  logic                    in_win;
  logic    [   NFFT_W-1:0] pos;
  logic    [   SLOT_W-1:0] slot;
  logic                    part_start;
  logic                    spare_ok;
  logic    [RX_PAGE_W-1:0] spare_now;
  logic                    drop;
  logic                    lost_now;
  logic                    write;
  logic    [RX_PAGE_W-1:0] write_page;
  logic                    close;
  logic                    arm_check;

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
  assign slot = pos[NFFT_W-1:8];
  assign part_start = pos[7:0] == 8'd0;

  // A page that arrives in the cycle it is needed is used at once
  assign spare_now = (take && take_stream == stream) ? i_page : spare_r[stream];
  assign spare_ok   = (spare_valid_r[stream] || (take && take_stream == stream)) && !ret_r[stream][{1'b0, slot}];
  assign drop = in_win && !(lost_r[stream] && !start) && part_start && !spare_ok;
  assign lost_now = (lost_r[stream] && !start) || drop;
  assign write = in_win && !lost_now;
  assign write_page = part_start ? spare_now : pages_r[stream][slot];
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

  // NEXT STATE
  always_comb begin
    count_ok_nxt    = count_ok_r;
    next_idx_nxt    = next_idx_r;
    open_nxt        = open_r;
    lost_nxt        = lost_r;
    pos_nxt         = pos_r;
    pages_nxt       = pages_r;
    held_nxt        = held_r;
    spare_nxt       = spare_r;
    spare_valid_nxt = spare_valid_r;
    want_nxt        = want_r;
    ret_nxt         = ret_r & ~ret_taken;
    ptr_nxt         = ptr_r;
    rec_wait_nxt    = rec_wait_r;
    rec_wr_nxt      = rec_wr_r;

    if (take) begin
      spare_nxt[take_stream]       = i_page;
      spare_valid_nxt[take_stream] = 1'b1;
      want_nxt[take_stream]        = 1'b0;
    end

    if (beat_r.valid && !flush_r) begin
      count_ok_nxt[stream] = count_ok;
      next_idx_nxt[stream] = idx + 1'b1;
    end

    if (in_win) begin
      pos_nxt[stream]  = pos + 1'b1;
      open_nxt[stream] = 1'b1;
      lost_nxt[stream] = lost_now;
      if (write && part_start) begin
        pages_nxt[stream][slot] = spare_now;
        held_nxt[stream][slot]  = 1'b1;
        spare_valid_nxt[stream] = 1'b0;
      end
      if (drop) begin
        ret_nxt[stream][PAGES_PER_SYM-1:0] = ret_nxt[stream][PAGES_PER_SYM-1:0] | held_r[stream];
        held_nxt[stream] = '0;
        want_nxt[stream] = 1'b0;
      end
      if (write && pos[7:0] == 8'(PAGE_WORDS - PREFETCH) && slot != SLOT_W'(PAGES_PER_SYM - 1)
          && !spare_valid_nxt[stream]) begin
        want_nxt[stream] = 1'b1;
      end
      if (close) begin
        open_nxt[stream] = 1'b0;
        lost_nxt[stream] = 1'b0;
        held_nxt[stream] = '0;
        ptr_nxt[stream] = !entry;
        rec_wait_nxt[carrier][entry][antenna] = 1'b0;
      end
    end

    if (arm_near && !spare_valid_nxt[arm_stream_r]) begin
      want_nxt[arm_stream_r] = 1'b1;
    end

    if (rec_valid_r && !flush_r && !rec_full) begin
      rec_wait_nxt[rec_in_r.car][rec_wr_r[rec_in_r.car]] = '1;
      rec_wr_nxt[rec_in_r.car] = !rec_wr_r[rec_in_r.car];
    end

    // A flush gives back every page the unit holds and forgets the records
    if (flush_r) begin
      for (int st = 0; st < N_STREAM; st++) begin
        ret_nxt[st] = ret_nxt[st] | {spare_valid_r[st], held_r[st]};
      end
      count_ok_nxt    = '0;
      open_nxt        = '0;
      lost_nxt        = '0;
      held_nxt        = '0;
      spare_valid_nxt = '0;
      want_nxt        = '0;
      ptr_nxt         = '0;
      rec_wait_nxt    = '0;
      rec_wr_nxt      = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_ok_r    <= '0;
      open_r        <= '0;
      lost_r        <= '0;
      held_r        <= '0;
      spare_valid_r <= '0;
      want_r        <= '0;
      ret_r         <= '0;
      ptr_r         <= '0;
      rec_wait_r    <= '0;
      rec_wr_r      <= '0;
      pos_r         <= '0;
    end else begin
      count_ok_r    <= count_ok_nxt;
      open_r        <= open_nxt;
      lost_r        <= lost_nxt;
      held_r        <= held_nxt;
      spare_valid_r <= spare_valid_nxt;
      want_r        <= want_nxt;
      ret_r         <= ret_nxt;
      ptr_r         <= ptr_nxt;
      rec_wait_r    <= rec_wait_nxt;
      rec_wr_r      <= rec_wr_nxt;
      pos_r         <= pos_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    next_idx_r <= next_idx_nxt;
    pages_r    <= pages_nxt;
    spare_r    <= spare_nxt;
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
      pool_we_r <= write;
      job_valid_r <= close;
      evt_r <= '0;
      evt_r.overrun <= drop;
      busy_r        <= (open_r != '0) || (held_r != '0) || (spare_valid_r != '0) || (ret_r != '0)
          || ret_valid_r || job_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pool_page_r  <= write_page;
    pool_addr_r  <= pos[7:0];
    pool_wdata_r <= beat_r.iq;
    if (close) begin
      job_r            <= '0;
      job_r.lost       <= lost_now;
      job_r.stream     <= stream;
      job_r.sfn        <= rec.sfn;
      job_r.subframe   <= rec.subframe;
      job_r.symbol     <= rec.symbol;
      job_r.cp_ext     <= rec.cp_ext;
      job_r.n_rb       <= rec.n_rb;
      job_r.comp       <= rec.comp;
      job_r.fft_shift  <= rec.fft_shift;
      job_r.last_of_sf <= rec.last_of_sf;
      job_r.pages      <= lost_now ? '0 : pages_nxt[stream];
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
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> i_page_ready)
  else $error("tba_rxwin: take without a ready page");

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

  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(
      o_ret_page
  )))
  else $error("tba_rxwin: return withdrawn before it was taken");

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write && part_start) |-> !held_r[stream][slot] && !ret_r[stream][{1'b0, slot}])
  else
    $error(
        "tba_rxwin: stream %0d page slot %0d reused while it holds a page",
        $sampled(
            stream
        ),
        $sampled(
            slot
        )
    );

  // Every page the unit holds sits in one place only: a spare, a window
  // slot, a slot owing its return, or the return register.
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
  else $error("tba_rxwin: a page is held twice inside the unit");

  for (genvar st = 0; st < N_STREAM; st++) begin : g_spare_check
    a_spare_not_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(spare_valid_r[st] && ret_r[st][SPARE]))
    else $error("tba_rxwin: stream %0d spare taken while its return is owed", st);
  end

  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);
  c_take_at_need :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    in_win && part_start && take && take_stream == stream);
`endif

endmodule
