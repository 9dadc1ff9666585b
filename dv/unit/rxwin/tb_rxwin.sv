`timescale 1ns / 1ps

// Unit testbench of the receive window unit, job scheduler and pool against a frame model of the windows.
module tb_rxwin;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam int unsigned PERIOD = CYC_PER_TS;  // cycles per stream sample
  localparam int unsigned PRACH_SAMPLES = PRACH_PAGES * PAGE_WORDS;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  string test_name;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $error("%0s", msg);
  endtask

  // DUT
  logic                                  flush;
  rx_beat_t                              beat;
  logic                                  rec_valid;
  rx_rec_t                               rec;
  logic                                  win_take;
  logic                                  page_ready;
  logic [RX_PAGE_W-1:0]                  page;
  logic                                  win_ret_valid;
  logic [RX_PAGE_W-1:0]                  win_ret_page;
  logic                                  win_ret_ready;
  logic                                  win_we;
  logic [RX_PAGE_W-1:0]                  win_wr_page;
  logic [7:0]                            win_wr_addr;
  cplx16_t                               win_wr_data;
  logic                                  win_job_valid;
  rx_job_t                               win_job;
  logic                                  win_busy;
  rx_evt_t                               win_evt;
  logic                                  prach_job_valid;
  rx_job_t                               prach_job;
  logic                                  prach_take;
  logic                                  prach_ret_valid;
  logic [RX_PAGE_W-1:0]                  prach_ret_page;
  logic                                  prach_ret_ready;
  logic                                  prach_we;
  logic                                  prach_wready;
  logic [RX_PAGE_W-1:0]                  prach_wr_page;
  logic [7:0]                            prach_wr_addr;
  cplx16_t                               prach_wr_data;
  logic                                  fft_job_valid;
  logic                                  fft_job_ready;
  rx_job_t                               fft_job;
  logic                                  free_valid;
  logic [RX_PAGE_W-1:0]                  free_page;
  logic                                  win_tail;
  logic                                  sym_tail;
  bit                                    tail_off;  // the gate test lets PRACH jobs start in even symbols' tails
  logic                                  fft_ret_valid;
  logic [RX_PAGE_W-1:0]                  fft_ret_page;
  logic                                  fft_ret_ready;
  logic [RX_PAGE_W:0]                    free_cnt;
  logic [RX_PAGE_W:0]                    free_min;
  logic [$clog2(RX_SYM_QUEUE+1)-1:0]     sym_room;
  logic [$clog2(RX_PRACH_QUEUE+1)-1:0]   prach_room;
  logic                                  sched_busy;
  logic                                  done_valid;
  rx_job_t                               done_job;
  logic [RX_POOL_PORTS-1:0]              pool_we;
  logic [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] pool_wr_page;
  logic [RX_POOL_PORTS-1:0][7:0]         pool_wr_addr;
  cplx16_t [RX_POOL_PORTS-1:0]           pool_wr_data;
  logic [RX_POOL_PORTS-1:0]              pool_re;
  logic [RX_POOL_PORTS-1:0][RX_PAGE_W-1:0] pool_rd_page;
  logic [RX_POOL_PORTS-1:0][7:0]         pool_rd_addr;
  logic [RX_POOL_PORTS-1:0]              pool_rd_valid;
  cplx16_t [RX_POOL_PORTS-1:0]           pool_rd_data;
  logic                                  fft_rd_en;
  logic [RX_PAGE_W-1:0]                  fft_rd_page;
  logic [7:0]                            fft_rd_addr;
  logic                                  fft_wr_en;
  logic [RX_PAGE_W-1:0]                  fft_wr_page;
  logic [7:0]                            fft_wr_addr;
  cplx16_t                               fft_wr_data;
  logic                                  pack_rd_en;
  logic [RX_PAGE_W-1:0]                  pack_rd_page;
  logic [7:0]                            pack_rd_addr;

  tba_rxwin u_win (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_beat       (beat),
      .i_rec_valid  (rec_valid),
      .i_rec        (rec),
      .i_sym_room   (sym_room),
      .o_take       (win_take),
      .i_page_ready (page_ready),
      .i_page       (page),
      .o_ret_valid  (win_ret_valid),
      .o_ret_page   (win_ret_page),
      .i_ret_ready  (win_ret_ready),
      .o_pool_we    (win_we),
      .o_pool_page  (win_wr_page),
      .o_pool_addr  (win_wr_addr),
      .o_pool_wdata (win_wr_data),
      .o_job_valid  (win_job_valid),
      .o_job        (win_job),
      .o_sym_tail   (win_tail),
      .o_busy       (win_busy),
      .o_evt        (win_evt)
  );

  tba_rxsched u_sched (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_flush           (flush),
      .i_sym_job_valid   (win_job_valid),
      .i_sym_job         (win_job),
      .i_prach_job_valid (prach_job_valid),
      .i_prach_job       (prach_job),
      .i_sym_tail        (sym_tail),
      .o_job_valid       (fft_job_valid),
      .o_job             (fft_job),
      .i_job_ready       (fft_job_ready),
      .i_win_take        (win_take),
      .i_prach_take      (prach_take),
      .o_page_ready      (page_ready),
      .o_page            (page),
      .i_fft_ret_valid   (fft_ret_valid),
      .i_fft_ret_page    (fft_ret_page),
      .o_fft_ret_ready   (fft_ret_ready),
      .i_win_ret_valid   (win_ret_valid),
      .i_win_ret_page    (win_ret_page),
      .o_win_ret_ready   (win_ret_ready),
      .i_prach_ret_valid (prach_ret_valid),
      .i_prach_ret_page  (prach_ret_page),
      .o_prach_ret_ready (prach_ret_ready),
      .i_free_valid      (free_valid),
      .i_free_page       (free_page),
      .o_sym_room        (sym_room),
      .o_prach_room      (prach_room),
      .o_free_cnt        (free_cnt),
      .o_free_min        (free_min),
      .o_busy            (sched_busy)
  );

  assign sym_tail = win_tail && !tail_off;

  // Window samples never wait, so a capture write waits while a window writes
  assign prach_wready = !win_we;
  assign pool_we[RX_POOL_PORT_WIN]      = win_we || prach_we;
  assign pool_wr_page[RX_POOL_PORT_WIN] = win_we ? win_wr_page : prach_wr_page;
  assign pool_wr_addr[RX_POOL_PORT_WIN] = win_we ? win_wr_addr : prach_wr_addr;
  assign pool_wr_data[RX_POOL_PORT_WIN] = win_we ? win_wr_data : prach_wr_data;
  assign pool_re[RX_POOL_PORT_WIN]      = pack_rd_en;
  assign pool_rd_page[RX_POOL_PORT_WIN] = pack_rd_page;
  assign pool_rd_addr[RX_POOL_PORT_WIN] = pack_rd_addr;
  assign pool_we[RX_POOL_PORT_FFT]      = fft_wr_en;
  assign pool_wr_page[RX_POOL_PORT_FFT] = fft_wr_page;
  assign pool_wr_addr[RX_POOL_PORT_FFT] = fft_wr_addr;
  assign pool_wr_data[RX_POOL_PORT_FFT] = fft_wr_data;
  assign pool_re[RX_POOL_PORT_FFT]      = fft_rd_en;
  assign pool_rd_page[RX_POOL_PORT_FFT] = fft_rd_page;
  assign pool_rd_addr[RX_POOL_PORT_FFT] = fft_rd_addr;

  tba_pool #(
      .N_PAGES (RX_N_PAGE),
      .N_PORTS (RX_POOL_PORTS)
  ) u_pool (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_wr_en    (pool_we),
      .i_wr_page  (pool_wr_page),
      .i_wr_addr  (pool_wr_addr),
      .i_wr_data  (pool_wr_data),
      .i_rd_en    (pool_re),
      .i_rd_page  (pool_rd_page),
      .i_rd_addr  (pool_rd_addr),
      .o_rd_valid (pool_rd_valid),
      .o_rd_data  (pool_rd_data)
  );

  tba_rx_pool_sva u_census (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_take            (page_ready && (win_take || prach_take)),
      .i_take_page       (page),
      .i_sym_push        (win_job_valid),
      .i_sym_job         (win_job),
      .i_prach_push      (prach_job_valid),
      .i_prach_job       (prach_job),
      .i_fft_valid       (fft_job_valid),
      .i_fft_ready       (fft_job_ready),
      .i_fft_job         (fft_job),
      .i_done_valid      (done_valid),
      .i_done_ready      (1'b1),
      .i_done_job        (done_job),
      .i_fft_ret_valid   (fft_ret_valid),
      .i_fft_ret_ready   (fft_ret_ready),
      .i_fft_ret_page    (fft_ret_page),
      .i_win_ret_valid   (win_ret_valid),
      .i_win_ret_ready   (win_ret_ready),
      .i_win_ret_page    (win_ret_page),
      .i_prach_ret_valid (prach_ret_valid),
      .i_prach_ret_ready (prach_ret_ready),
      .i_prach_ret_page  (prach_ret_page),
      .i_drain_valid     (u_sched.drain_ret_valid),
      .i_drain_ready     (u_sched.drain_ret_ready),
      .i_drain_page      (u_sched.drain_ret_page),
      .i_free_valid      (free_valid),
      .i_free_page       (free_page),
      .i_pool_we         (pool_we),
      .i_pool_wr_page    (pool_wr_page),
      .i_pool_re         (pool_re),
      .i_pool_rd_page    (pool_rd_page)
  );

  // SAMPLE VALUES
  // Every stream sample and capture sample has its own value, so a word in
  // the wrong page, slot, stream or frame never matches by chance.
  function automatic logic [31:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  function automatic logic [31:0] sample_value(input int stream, input longint n);
    return mix({4'd1, 4'(stream), 56'(n)});
  endfunction

  function automatic logic [31:0] capture_value(input int capture, input int k);
    return mix({4'd2, 28'(capture), 32'(k)});
  endfunction

  // SETTINGS
  int frame_sf;  // subframes per testbench frame
  int frame_len;  // samples per testbench frame
  int n_frames;  // frames with records per epoch
  int adv[N_CAR][2];  // FFT_ADV of each carrier in even and odd frames
  bit car_en[N_CAR];
  bit ext_cp[N_CAR][N_SUBFRAME];
  bit long_lead[N_CAR];  // record one symbol ahead, else at the symbol start
  int stall_pct;
  int free_delay;
  int read_gap;  // idle cycles between FFT reads
  bit prach_on;
  int offsets[N_STREAM];  // cycle of each stream's beat in its 16-cycle period
  int stream_at[PERIOD];
  bit prach_gate;  // first PRACH job of a capture pair waits for a symbol push
  bit tail_probe;  // a capture pushes its job in the tails of symbols 5 and 11
  bit flush_q;
  int open_at_flush;
  int spares_at_flush;

  // EXPECTED WINDOWS
  typedef struct {
    int      key;
    longint  start;  // sample of the window's first sample since the epoch began
    rx_rec_t rec;
  } window_t;

  typedef struct {
    longint  issue;  // sample at which the record goes out
    longint  start;
    rx_rec_t rec;
  } record_t;

  record_t records[$];
  window_t open_win[N_STREAM][$];

  // TAIL TIMING
  // A window's tail is its last TAIL_SAMPLES samples. The scheduler must see
  // it from the third cycle after the tail's first beat, and we hold it until
  // the window's last beat, which needs no assumption on when the flag falls.
  localparam int unsigned TAIL_SAMPLES = 264;
  localparam int unsigned TAIL_LAG = 3;

  bit     tail_open[N_STREAM];
  int     tail_age[N_STREAM];  // cycles since the tail's first beat
  logic   tail_now;  // a window is in its tail in this cycle and the flag is not lifted
  bit     tail_prev;
  int     tail_starts;  // PRACH jobs started in a window's tail
  int     tail_clear_starts;  // PRACH jobs started outside every tail
  int     tail_ready;  // PRACH jobs pushed in a tail with no job ahead and the FFT idle
  bit     probe_hold;  // no random capture starts until the tail probe's
  bit     probe_ask;  // the next capture is a tail probe
  int      finish_order[$];
  window_t expect_sym[int];
  int      capture_of[int];

  function automatic int job_key(input logic prach, input int stream, input int sfn, input int subframe,
                                 input int symbol);
    return {prach, 3'(stream), 10'(sfn), 4'(subframe), 4'(symbol)};
  endfunction

  // Symbols of a subframe: start and CP of each, from TS 36.211
  function automatic int sym_count(input bit ext);
    return ext ? SYM_PER_SF_EXT : SYM_PER_SF_NORM;
  endfunction

  function automatic int sym_cp(input bit ext, input int symbol);
    if (ext) return CP_EXT;
    return (symbol == 0 || symbol == 7) ? CP_NORM_FIRST : CP_NORM;
  endfunction

  function automatic int sym_start(input bit ext, input int symbol);
    int t = 0;
    for (int k = 0; k < symbol; k++) t += sym_cp(ext, k) + NFFT;
    return t;
  endfunction

  // DRIVER STATE
  int     epoch;
  longint n;  // sample of the current period since the epoch began
  longint lock_n;  // sample of the epoch's first frame start
  int     phase;  // cycle within the period
  bit     driving;
  bit     aligned_on;
  bit     records_on;
  int     sfn_base;
  int     rec_count;

  // Records stay in issue order, records of one sample in the order made
  task automatic insert_record(input record_t r);
    int at = records.size();
    while (at > 0 && records[at-1].issue > r.issue) at--;
    records.insert(at, r);
  endtask

  task automatic build_records();
    longint prev_sym[N_CAR];
    records.delete();
    for (int c = 0; c < N_CAR; c++) prev_sym[c] = -1;
    for (int f = 0; f < n_frames; f++) begin
      for (int sf = 0; sf < frame_sf; sf++) begin
        for (int c = 0; c < N_CAR; c++) begin
          bit ext;
          if (!car_en[c]) continue;
          ext = ext_cp[c][sf];
          for (int sym = 0; sym < sym_count(ext); sym++) begin
            record_t r;
            longint t_sym;
            int win_start;
            t_sym = longint'(f) * frame_len + sf * SUBFRAME_TS + sym_start(ext, sym);
            win_start = sf * SUBFRAME_TS + sym_start(ext, sym) + sym_cp(ext, sym) - adv[c][f%2];
            // A window after the end of its CP must still end in its subframe
            if (win_start + NFFT > (sf + 1) * SUBFRAME_TS) win_start = (sf + 1) * SUBFRAME_TS - NFFT;
            r.rec            = '0;
            r.rec.car        = c[0];
            r.rec.sfn        = 10'(sfn_base + f);
            r.rec.subframe   = 4'(sf);
            r.rec.symbol     = 4'(sym);
            r.rec.cp_ext     = ext;
            r.rec.win_start  = TS_IDX_W'(win_start);
            r.rec.n_rb       = RB_W'($urandom_range(6, 100));
            r.rec.comp       = 1'($urandom_range(1));
            r.rec.fft_shift  = 11'($urandom_range(2047));
            r.rec.last_of_sf = (sym == sym_count(ext) - 1);
            r.start = lock_n + longint'(f) * frame_len + win_start;
            r.issue = lock_n + ((long_lead[c] && prev_sym[c] >= 0) ? prev_sym[c] : t_sym);
            if (long_lead[c] && prev_sym[c] < 0) r.issue = lock_n + t_sym - 2000;
            if (r.issue < 0) r.issue = 0;
            prev_sym[c] = t_sym;
            insert_record(r);
          end
        end
      end
    end
  endtask

  // ADMISSION MODEL
  // The symbol queue holds RX_SYM_QUEUE jobs behind the scheduler's output
  // register, which offers the next job to the FFT. A record is admitted
  // when, as its carrier's first stream comes ARM_AHEAD samples before the
  // window, the free entries less the entries promised to admitted windows
  // that have not pushed yet leave room for four jobs. Jobs are counted as
  // pushed at their window's last sample and as gone when the FFT takes
  // them.
  localparam int unsigned ARM_AHEAD = 16;
  localparam int unsigned QUIET = 8;  // cycles around a decision in which a count may be off by one

  bit     admit_of[int];  // per record: admitted
  int     sym_decisions[int];  // per symbol: bit 2c admitted, bit 2c+1 refused
  int     model_pushed;  // symbol jobs of admitted windows
  int     model_taken;  // symbol jobs taken by the FFT
  int     model_admitted;  // admitted records
  longint last_push;
  longint last_take;
  int     refused_records;
  int     refused_windows;
  int     refused_late;  // records refused in the last frame
  bit     arm_blackout;  // a window start is near ARM_AHEAD samples away
  int     room_checks;
  bit     race;  // carrier 0 decides in the cycle after a push of carrier 1
  int     race_decisions;  // decisions in the cycle after a push
  int     race_tight;  // of those, refused by a single entry

  function automatic int record_key(input rx_rec_t r);
    return job_key(1'b0, int'(r.car), r.sfn, r.subframe, r.symbol);
  endfunction

  function automatic bit admit_rule(input int queue, input int promised);
    return (int'(RX_SYM_QUEUE) - queue - promised) >= int'(N_ANT);
  endfunction

  // Symbol jobs in the queue: those held less one in the output register
  function automatic int model_queue();
    return model_pushed - model_taken - ((fft_job_valid && !fft_job.prach) ? 1 : 0);
  endfunction

  function automatic void model_clear();
    model_pushed   = 0;
    model_taken    = 0;
    model_admitted = 0;
    last_push      = -1000;
    last_take      = -1000;
  endfunction

  task automatic model_admit(input rx_rec_t r);
    int  queue;
    int  promised;
    bit  admit;
    int  sk;
    if (admit_of.exists(record_key(r))) return;
    queue    = model_queue();
    promised = int'(N_ANT) * model_admitted - model_pushed;
    admit    = admit_rule(queue, promised);
    // A push moves an entry from promised to queued, so only a take or a push
    // into an empty output register can make the count uncertain
    if ((cycle - last_take <= QUIET || (cycle - last_push <= QUIET && !(fft_job_valid && !fft_job.prach)))
        && admit_rule(queue - 1, promised) != admit_rule(queue + 1, promised)) begin
      fail($sformatf("record %0d.%0d.%0d of carrier %0d: a push or take too near its admission", r.sfn,
                     r.subframe, r.symbol, r.car));
    end
    admit_of[record_key(r)] = admit;
    if (cycle - last_push == 1) begin
      race_decisions++;
      if (int'(RX_SYM_QUEUE) - queue - promised == int'(N_ANT) - 1) race_tight++;
    end
    sk = job_key(1'b0, 0, r.sfn, r.subframe, r.symbol);
    if (!sym_decisions.exists(sk)) sym_decisions[sk] = 0;
    sym_decisions[sk] |= admit ? (1 << (2 * r.car)) : (2 << (2 * r.car));
    if (admit) begin
      model_admitted++;
    end else begin
      refused_records++;
      if (r.sfn == 10'(sfn_base + n_frames - 1)) refused_late++;
    end
  endtask

  task automatic model_push();
    model_pushed++;
    last_push = cycle;
    if (model_pushed - model_taken - 1 > int'(RX_SYM_QUEUE))
      fail($sformatf("%0d symbol jobs held, more than the queue and its output register",
                     model_pushed - model_taken));
  endtask

  // A refused window holds no page at the sample it would have started
  task automatic check_refused_start(input int stream, input window_t w);
    if (!admit_of.exists(record_key(w.rec)) || admit_of[record_key(w.rec)]) return;
    if (u_win.u_pages.spare_valid_r[stream] || u_win.u_pages.held_r[stream] != '0)
      fail($sformatf("stream %0d holds a page for refused window %06h", stream, w.key));
  endtask

  function automatic int partial_symbols();
    int count = 0;
    foreach (sym_decisions[k]) begin
      if ((sym_decisions[k] & 5) != 0 && (sym_decisions[k] & 10) != 0) count++;
    end
    return count;
  endfunction

  // One record per cycle, then the beat of the stream whose turn it is
  task automatic drive_cycle();
    int stream;
    rec_valid <= 1'b0;
    rec <= 'x;
    if (records_on && records.size() != 0 && records[0].issue <= n) begin
      record_t r;
      r = records.pop_front();
      rec_valid <= 1'b1;
      rec <= r.rec;
      rec_count++;
      for (int a = 0; a < N_ANT; a++) begin
        window_t w;
        int s = 2 * a + r.rec.car;
        w.key   = job_key(1'b0, s, r.rec.sfn, r.rec.subframe, r.rec.symbol);
        w.start = r.start;
        w.rec   = r.rec;
        open_win[s].push_back(w);
        expect_sym[w.key] = w;
      end
    end
    if (prach_gate && phase == 0 && open_win[0].size() != 0 && open_win[0][0].start + NFFT - 1 == n + 700
        && open_win[0][0].rec.symbol % 2 == 0)
      cap_pair = 2;
    // Tail probe: random captures stop 600 samples before the end of stream
    // 0's window, and a capture asked for 280 samples before it pushes its
    // job about 150 samples into the tail. The FFT has been idle for some
    // time by then, so only the tail rule holds the job.
    if (tail_probe && phase == 0 && open_win[0].size() != 0 && open_win[0][0].rec.symbol % 6 == 5) begin
      if (open_win[0][0].start + NFFT - 1 == n + 600) probe_hold = 1'b1;
      if (open_win[0][0].start + NFFT - 1 == n + 280) probe_ask = 1'b1;
    end
    // The gate needs a PRACH job to start at a window's end, which the tail
    // hold forbids, so it is lifted in even symbols only
    if (prach_gate && open_win[0].size() != 0) tail_off = (open_win[0][0].rec.symbol % 2 == 0);
    stream = stream_at[phase];
    if (driving && stream >= 0) begin
      longint pos = n - lock_n;
      beat.valid   <= 1'b1;
      beat.stream  <= STREAM_W'(stream);
      beat.aligned <= aligned_on && (pos >= 0);
      beat.sof     <= aligned_on && (pos >= 0) && (pos % frame_len == 0);
      beat.iq      <= sample_value(stream, (longint'(epoch) << 40) | n);
      if (open_win[stream].size() != 0 && aligned_on) begin
        window_t w;
        w = open_win[stream][0];
        if (w.start + NFFT - TAIL_SAMPLES == n && admit_of.exists(record_key(w.rec))
            && admit_of[record_key(w.rec)]) begin
          tail_open[stream] = 1'b1;
          tail_age[stream]  = 0;
        end
        if (w.start - ARM_AHEAD == n) model_admit(w.rec);
        if (w.start == n) check_refused_start(stream, w);
        if (w.start + NFFT - 1 == n) begin
          if (!admit_of.exists(record_key(w.rec))) begin
            fail($sformatf("window %06h ends without an admission decision", w.key));
          end else if (admit_of[record_key(w.rec)]) begin
            finish_order.push_back(w.key);
            model_push();
          end else begin
            refused_windows++;
          end
          void'(open_win[stream].pop_front());
        end
      end
    end else begin
      beat <= '0;
    end
    tail_now <= 1'b0;
    foreach (tail_open[s]) begin
      if (tail_open[s] && tail_age[s] >= TAIL_LAG && !tail_off) tail_now <= 1'b1;
    end
    foreach (tail_open[s]) begin
      if (tail_open[s]) tail_age[s]++;
      if (tail_open[s] && stream == s && driving
          && (open_win[s].size() == 0 || open_win[s][0].start + NFFT - TAIL_SAMPLES > n))
        tail_open[s] = 1'b0;
    end
    arm_blackout = 1'b0;
    foreach (open_win[s]) begin
      if (open_win[s].size() != 0 && open_win[s][0].start - n >= ARM_AHEAD - 3
          && open_win[s][0].start - n <= ARM_AHEAD + 3)
        arm_blackout = 1'b1;
    end
    phase++;
    if (phase == PERIOD) begin
      phase = 0;
      n++;
    end
  endtask

  // Each step drives the inputs of the cycle that starts at the current edge
  task automatic step();
    drive_cycle();
    @(posedge clk);
  endtask

  task automatic run_cycles(input longint count);
    repeat (count) step();
  endtask

  task automatic run_to_sample(input longint target);
    while (n < target) step();
  endtask

  // A new lock: windows and records of the old one are forgotten. The beat
  // order goes on, as the down-converter's does, so a stream never comes in
  // two cycles in a row; streams before the current cycle in the period
  // start at sample 1.
  task automatic start_epoch(input int warmup);
    epoch++;
    sfn_base = (sfn_base + 37) % 1024;
    n = 0;
    lock_n = warmup;
    driving = 1'b1;
    aligned_on = 1'b1;
    records_on = 1'b1;
    foreach (open_win[s]) open_win[s].delete();
    foreach (tail_open[s]) tail_open[s] = 1'b0;
    finish_order.delete();
    build_records();
  endtask

  // FFT AND PACKER MODEL
  // The FFT stage takes one job at a time and reads its pages through the
  // FFT port, checking every sample, and returns each page the packer does
  // not read after its last read. A symbol job lists the pages of its last
  // keep parts first, so part j is read from list entry (j + keep) mod 8. It then writes the inverted samples of
  // positions 0 up to the job's bin count back through the same port while
  // it reads the next job. The packer reads them through the window port and
  // frees each page free_delay cycles after its last read, as the bin packer
  // does.
  typedef struct {
    longint               due;
    logic [RX_PAGE_W-1:0] page;
  } free_t;

  typedef struct {
    rx_job_t job;
    int      key;
    int      samples;
    int      bin_count;  // bins the packer sends: 12 N, or 839 (format 4: 139) for PRACH
    int      keep;  // pages holding them
  } model_job_t;

  bit         fft_hold;
  int         fft_allow;  // jobs the FFT may still take while held
  bit         stall_test;  // FFT stopped on purpose, no take near an admission decision
  bit         flush_hold_ready;  // FFT ready whenever idle from the second flush cycle
  bit         free_hold;
  bit         fft_active;  // the FFT stage reads a job
  model_job_t rd_job;
  int         rd_issued;
  int         rd_received;
  int         rd_gap;
  int         rd_bad;
  model_job_t wr_queue[$];
  bit         wr_active;
  model_job_t wr_job;
  int         wr_k;
  model_job_t pack_queue[$];
  bit         pack_active;
  model_job_t pack_job;
  int         pack_issued;
  int         pack_received;
  int         pack_bad;
  free_t      free_q[$];
  logic [RX_PAGE_W-1:0] fft_ret_q[$];
  int         fft_returns;
  int         model_pages;  // pages the model holds: taken from the scheduler, not yet freed
  int         jobs_good;
  int         jobs_lost;
  int         jobs_prach;
  int         overruns;
  longint     sym_waiting[$];  // push cycles of symbol jobs not yet taken by the FFT
  bit         fft_valid_q;
  bit         fft_taken_q;
  int         pushes_in_flush;
  int         flush_cycles;
  int         queued_at_flush;
  int         lost_late;
  int         gate_wait;
  bit         push_now;
  bit         gate_pending;  // first job of a capture pair pushed, not yet taken
  bit         push_prev;
  int         prach_waiting;  // PRACH jobs pushed and not yet taken by the FFT
  int         gate_hits;  // PRACH jobs taken in the cycle after a symbol push
  int         tail_holds;  // cycles in a window's tail with a PRACH job waiting
  bit         flush_recent;  // a flush in this or the cycle before
  bit         ready_now;

  function automatic int page_count(input rx_job_t job);
    return job.lost ? 0 : (job.prach ? PRACH_PAGES : PAGES_PER_SYM);
  endfunction

  function automatic logic [31:0] expected_word(input model_job_t mj, input int k);
    if (mj.job.prach) return capture_value(capture_of[mj.key], k);
    return sample_value(mj.job.stream, (longint'(epoch) << 40) | (expect_sym[mj.key].start + k));
  endfunction

  task automatic fft_accept(input rx_job_t job, output model_job_t mj);
    mj.job = job;
    if (job.prach) begin
      mj.key = job_key(1'b1, job.stream, job.sfn, job.subframe, job.symbol);
      mj.samples = PRACH_SAMPLES;
      if (!capture_of.exists(mj.key)) begin
        fail($sformatf("unexpected PRACH job of stream %0d", job.stream));
        mj.samples = 0;
      end
      jobs_prach++;
    end else begin
      mj.key = job_key(1'b0, job.stream, job.sfn, job.subframe, job.symbol);
      if (sym_waiting.size() == 0) fail("FFT took a symbol job that was never pushed");
      else void'(sym_waiting.pop_front());
      if (finish_order.size() == 0) begin
        fail($sformatf("job of stream %0d symbol %0d.%0d.%0d with no finished window", job.stream, job.sfn,
                       job.subframe, job.symbol));
      end else begin
        int want;
        want = finish_order.pop_front();
        if (want != mj.key) fail($sformatf("job %06h out of finish order, expected %06h", mj.key, want));
      end
      mj.samples = NFFT;
      if (!expect_sym.exists(mj.key)) begin
        fail($sformatf("job %06h has no record", mj.key));
        mj.samples = 0;
      end else begin
        rx_rec_t r;
        r = expect_sym[mj.key].rec;
        if (job.cp_ext != r.cp_ext || job.n_rb != r.n_rb || job.comp != r.comp || job.fft_shift != r.fft_shift
            || job.last_of_sf != r.last_of_sf || job.sat || stream_car(job.stream) != r.car)
          fail($sformatf("job %06h fields differ from its record", mj.key));
      end
      if (job.lost) begin
        jobs_lost++;
        if (job.pages != '0) fail($sformatf("lost job %06h names pages", mj.key));
        if (job.sfn == 10'(sfn_base + n_frames - 1)) lost_late++;
        mj.samples = 0;
      end
    end
    if (mj.samples == 0) mj.bin_count = 0;
    else if (job.prach) mj.bin_count = (job.n_rb[2:0] == 3'd4) ? 139 : 839;
    else mj.bin_count = 12 * int'(job.n_rb);
    mj.keep = (mj.bin_count + PAGE_WORDS - 1) / PAGE_WORDS;
    model_pages += page_count(job);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      fft_active = 1'b0;
      wr_active = 1'b0;
      pack_active = 1'b0;
      wr_queue.delete();
      pack_queue.delete();
      free_q.delete();
      fft_ret_q.delete();
      fft_ret_valid <= 1'b0;
      fft_returns = 0;
      sym_waiting.delete();
      model_pages = 0;
      prach_waiting = 0;
      gate_pending = 1'b0;
      fft_valid_q = 1'b0;
      fft_taken_q = 1'b0;
      flush_cycles = 0;
      model_clear();
      fft_job_ready <= 1'b0;
      fft_rd_en <= 1'b0;
      fft_wr_en <= 1'b0;
      pack_rd_en <= 1'b0;
      free_valid <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      if ($isunknown({win_take, win_we, win_job_valid, win_ret_valid, fft_job_valid, page_ready, win_busy,
                      sched_busy, win_evt}))
        fail($sformatf("unknown control output in cycle %0d", cycle));

      // Symbol jobs first: a PRACH job may only reach the FFT port when every
      // symbol job pushed two or more cycles before has been taken.
      if (fft_job_valid && fft_job.prach && (!fft_valid_q || fft_taken_q)) begin
        if (sym_waiting.size() != 0 && sym_waiting[0] <= cycle - 2)
          fail("PRACH job offered while a symbol job waits");
      end

      // Tail rule: a PRACH job offered now was loaded in the cycle before.
      // Flush drains are exempt and so are the cycles just after one.
      if (fft_job_valid && fft_job.prach && (!fft_valid_q || fft_taken_q) && flush_cycles == 0
          && !flush_recent) begin
        if (tail_prev) begin
          tail_starts++;
          fail($sformatf("PRACH job of stream %0d started in cycle %0d, inside a window's last %0d samples",
                         fft_job.stream, cycle - 1, TAIL_SAMPLES));
        end else begin
          tail_clear_starts++;
        end
      end
      tail_prev = tail_now;
      fft_valid_q = fft_job_valid;
      fft_taken_q = fft_job_valid && fft_job_ready;

      // flush monitor
      flush_recent = flush || flush_cycles != 0;
      if (flush) begin
        if (flush_cycles == 0) queued_at_flush = sym_waiting.size();
        flush_cycles++;
        if (flush_cycles > 2 && win_job_valid) pushes_in_flush++;
        if (flush_cycles > 2 && fft_job_valid) fail("job offered to the FFT during a flush");
      end else begin
        flush_cycles = 0;
      end

      done_valid <= 1'b0;
      push_prev = push_now;
      push_now = win_job_valid;
      if (win_job_valid) sym_waiting.push_back(cycle);
      if (win_evt.overrun) overruns++;

      // Free entries: the symbol queue less the output register's job, once
      // no push or take is near. A flush empties both.
      if (flush) model_clear();
      if (!flush && flush_cycles == 0 && cycle - last_push > QUIET && cycle - last_take > QUIET
          && !win_job_valid) begin
        room_checks++;
        if (int'(sym_room) != int'(RX_SYM_QUEUE) - model_queue())
          fail($sformatf("cycle %0d: %0d symbol queue entries free, expected %0d", cycle, sym_room,
                         int'(RX_SYM_QUEUE) - model_queue()));
      end
      if (prach_room > RX_PRACH_QUEUE) fail($sformatf("%0d PRACH queue entries free", prach_room));

      // FFT stage: hand-off and reads, one per cycle or spaced by read_gap
      if (fft_job_valid && fft_job_ready) begin
        if (!fft_job.prach) begin
          model_taken++;
          last_take = cycle;
        end
        if (fft_hold && fft_allow > 0) fft_allow--;
        if (fft_job.prach && push_prev && prach_waiting >= 2) gate_hits++;
        fft_accept(fft_job, rd_job);
        rd_issued = 0;
        rd_received = 0;
        rd_gap = 0;
        rd_bad = 0;
        if (rd_job.samples == 0) wr_queue.push_back(rd_job);
        else fft_active = 1'b1;
      end
      // PRACH jobs held by the tail rule alone
      if (prach_job_valid && tail_now && sym_waiting.size() == 0 && prach_waiting == 0 && !fft_job_valid
          && !fft_active && !gate_pending && !flush_recent)
        tail_ready++;
      // With the PRACH gate the FFT takes no PRACH job from the push of the
      // first job of a capture pair until a symbol push, so the port frees
      // just as a symbol job enters an empty queue while the second PRACH
      // job waits.
      if (prach_job_valid) prach_waiting++;
      if (sym_tail && prach_waiting > 0 && !(fft_job_valid && fft_job.prach)) tail_holds++;
      if (fft_job_valid && fft_job_ready && fft_job.prach) prach_waiting--;
      ready_now = !fft_active && !(fft_job_valid && fft_job_ready) && (!fft_hold || fft_allow > 0)
          && ($urandom_range(99) >= stall_pct);
      if (stall_test && arm_blackout) ready_now = 1'b0;
      if (flush_hold_ready && flush_cycles >= 1) ready_now = !fft_active;
      if (prach_job_valid && prach_job.symbol == 4'd1) gate_pending = 1'b1;
      if (fft_job_valid && fft_job_ready && fft_job.prach && fft_job.symbol == 4'd1) gate_pending = 1'b0;
      if (prach_gate && gate_pending && !(fft_job_valid && !fft_job.prach) && !fft_active) begin
        if (!win_job_valid && gate_wait < 16000) begin
          ready_now = 1'b0;
          gate_wait++;
        end else begin
          ready_now = 1'b1;
          gate_wait = 0;
        end
      end
      fft_job_ready <= ready_now;

      fft_rd_en <= 1'b0;
      if (fft_active && rd_issued < rd_job.samples) begin
        if (rd_gap == 0) begin
          // a symbol job lists its last keep parts first
          int slot;
          slot = rd_job.job.prach ? rd_issued / PAGE_WORDS
                                  : (rd_issued / PAGE_WORDS + rd_job.keep) % PAGES_PER_SYM;
          fft_rd_en <= 1'b1;
          fft_rd_page <= rd_job.job.pages[slot];
          fft_rd_addr <= 8'(rd_issued % PAGE_WORDS);
          if (rd_issued % PAGE_WORDS == PAGE_WORDS - 1 && slot >= rd_job.keep)
            fft_ret_q.push_back(rd_job.job.pages[slot]);
          rd_issued++;
          rd_gap = read_gap;
        end else begin
          rd_gap--;
        end
      end
      if (pool_rd_valid[RX_POOL_PORT_FFT]) begin
        if (!fft_active || rd_received >= rd_job.samples) begin
          fail("FFT port read data with no read in flight");
        end else begin
          if (pool_rd_data[RX_POOL_PORT_FFT] !== expected_word(rd_job, rd_received)) begin
            if (rd_bad < 3)
              $display("  job %06h sample %0d: %08h, expected %08h", rd_job.key, rd_received,
                       pool_rd_data[RX_POOL_PORT_FFT], expected_word(rd_job, rd_received));
            rd_bad++;
          end
          rd_received++;
          if (rd_received == rd_job.samples) begin
            fft_active = 1'b0;
            if (rd_bad != 0)
              fail($sformatf("job %06h: %0d of %0d samples wrong", rd_job.key, rd_bad, rd_job.samples));
            else if (!rd_job.job.prach) jobs_good++;
            wr_queue.push_back(rd_job);
          end
        end
      end

      // packer: reads through the window port, frees each page after its last read.
      // It runs ahead of the write-back so that it starts a job the cycle after its done.
      pack_rd_en <= 1'b0;
      if (!pack_active && pack_queue.size() != 0) begin
        pack_job = pack_queue.pop_front();
        pack_issued = 0;
        pack_received = 0;
        pack_bad = 0;
        pack_active = 1'b1;
      end
      if (pack_active && pack_issued < pack_job.bin_count) begin
        pack_rd_en <= 1'b1;
        pack_rd_page <= pack_job.job.pages[pack_issued/PAGE_WORDS];
        pack_rd_addr <= 8'(pack_issued % PAGE_WORDS);
        if (pack_issued % PAGE_WORDS == PAGE_WORDS - 1 || pack_issued == pack_job.bin_count - 1) begin
          free_t f;
          f.due  = cycle + free_delay;
          f.page = pack_job.job.pages[pack_issued/PAGE_WORDS];
          free_q.push_back(f);
        end
        pack_issued++;
      end
      if (pool_rd_valid[RX_POOL_PORT_WIN]) begin
        if (!pack_active || pack_received >= pack_job.bin_count) begin
          fail("window port read data with no read in flight");
        end else begin
          if (pool_rd_data[RX_POOL_PORT_WIN] !== ~expected_word(pack_job, pack_received)) pack_bad++;
          pack_received++;
        end
      end
      if (pack_active && pack_received == pack_job.bin_count) begin
        pack_active = 1'b0;
        if (pack_bad != 0)
          fail($sformatf("job %06h: %0d of %0d written-back samples wrong", pack_job.key, pack_bad, pack_job.bin_count));
      end

      // FFT stage: inverted samples written back, then the job goes to the packer
      fft_wr_en <= 1'b0;
      if (!wr_active && wr_queue.size() != 0) begin
        wr_job = wr_queue.pop_front();
        wr_k = 0;
        wr_active = 1'b1;
      end
      if (wr_active) begin
        if (wr_k < wr_job.bin_count) begin
          fft_wr_en <= 1'b1;
          fft_wr_page <= wr_job.job.pages[wr_k/PAGE_WORDS];
          fft_wr_addr <= 8'(wr_k % PAGE_WORDS);
          fft_wr_data <= ~expected_word(wr_job, wr_k);
          wr_k++;
        end else begin
          wr_active = 1'b0;
          done_valid <= 1'b1;
          done_job <= wr_job.job;
          pack_queue.push_back(wr_job);
        end
      end

      // FFT returns, held until taken
      if (fft_ret_valid && fft_ret_ready) begin
        fft_returns++;
        model_pages--;
      end
      if (!fft_ret_valid || fft_ret_ready) begin
        fft_ret_valid <= 1'b0;
        if (fft_ret_q.size() != 0) begin
          fft_ret_valid <= 1'b1;
          fft_ret_page <= fft_ret_q.pop_front();
        end
      end

      // page frees
      free_valid <= 1'b0;
      if (!free_hold && free_q.size() != 0 && free_q[0].due <= cycle) begin
        free_t f;
        f = free_q.pop_front();
        free_valid <= 1'b1;
        free_page <= f.page;
        model_pages--;
      end
    end
  end

  // PRACH CAPTURE MODEL
  // Takes four pages when the window unit does not take, writes a capture
  // through the shared port when the window unit does not write, and either
  // pushes a PRACH job or returns the pages. With ret_sync the model makes a
  // single capture and returns it in a cycle in which the window unit
  // returns a page too, so that the return merge must hold it back.
  bit                                    cap_want;
  bit                                    cap_writing;
  bit                                    cap_returning;
  logic [PRACH_PAGES-1:0][RX_PAGE_W-1:0] cap_list;
  int                                    cap_taken;
  int                                    cap_k;
  int                                    cap_ret;
  int                                    cap_id;
  int                                    cap_stream;
  longint                                cap_next;
  int                                    cap_returned;
  bit                                    cap_ret_wait;
  bit                                    cap_ret_late;
  bit                                    cap_ret_go;
  bit                                    cap_ret_sync;
  longint                                cap_ret_since;
  int                                    cap_gap_min;
  int                                    cap_gap_max;
  int                                    cap_pair;  // captures asked for just before a window end
  bit                                    cap_first;  // first capture of a pair
  bit                                    cap_probe;  // a tail probe, whose job is always pushed
  int                                    ret_meets;  // PRACH returns offered with a window return

  assign prach_take      = cap_want && page_ready && !win_take;
  assign prach_we        = cap_writing && prach_wready;
  assign prach_wr_page   = cap_list[cap_k/PAGE_WORDS];
  assign prach_wr_addr   = 8'(cap_k % PAGE_WORDS);
  assign prach_wr_data   = capture_value(cap_id, cap_k);
  assign cap_ret_go      = cap_ret_wait && (!cap_ret_sync || win_ret_valid || cap_ret_late);
  assign prach_ret_valid = cap_returning || cap_ret_go;
  assign prach_ret_page  = cap_list[cap_ret];

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_want <= 1'b0;
      cap_writing <= 1'b0;
      cap_returning <= 1'b0;
      prach_job_valid <= 1'b0;
      cap_k <= 0;
      cap_ret <= 0;
      cap_ret_wait <= 1'b0;
      cap_ret_late <= 1'b0;
      cap_taken = 0;
      cap_pair = 0;
      cap_next = cycle + 3000;
    end else begin
      prach_job_valid <= 1'b0;
      if (prach_take) begin
        cap_list[cap_taken] <= page;
        cap_taken++;
        if (cap_taken == PRACH_PAGES) begin
          cap_want <= 1'b0;
          cap_writing <= 1'b1;
          cap_k <= 0;
        end
      end
      if (prach_we) begin
        cap_k <= cap_k + 1;
        if (cap_k == PRACH_SAMPLES - 1) begin
          cap_writing <= 1'b0;
          if ((cap_id % 4 == 3 && cap_pair == 0 && !cap_first && !cap_probe) || cap_ret_sync) begin
            cap_ret_wait <= 1'b1;
            cap_ret_since = cycle;
            cap_ret <= 0;
          end else begin
            rx_job_t job;
            job = '0;
            job.prach = 1'b1;
            job.stream = STREAM_W'(cap_stream);
            job.sfn = 10'(cap_id);
            job.subframe = 4'(cap_id >> 10);
            job.symbol = 4'(cap_first);
            job.n_rb = RB_W'(cap_id % 5);
            for (int p = 0; p < PRACH_PAGES; p++) job.pages[p] = cap_list[p];
            capture_of[job_key(1'b1, cap_stream, job.sfn, job.subframe, job.symbol)] = cap_id;
            prach_job_valid <= 1'b1;
            prach_job <= job;
          end
        end
      end
      if (cap_ret_wait && cycle - cap_ret_since > 200000) cap_ret_late <= 1'b1;
      if (cap_ret_go) begin
        cap_ret_wait <= 1'b0;
        cap_ret_late <= 1'b0;
        cap_returning <= 1'b1;
      end
      if (prach_ret_valid && win_ret_valid) ret_meets++;
      if (prach_ret_valid && prach_ret_ready) begin
        cap_ret <= cap_ret + 1;
        cap_returned++;
        if (cap_ret == PRACH_PAGES - 1) cap_returning <= 1'b0;
      end
      if (prach_on && !flush && !cap_want && !cap_writing && !cap_returning && !cap_ret_wait
          && ((cycle >= cap_next && !probe_hold) || cap_pair > 0 || probe_ask)) begin
        cap_first = (cap_pair == 2);
        cap_probe = (cap_pair == 0) && probe_ask;
        if (cap_pair > 0) cap_pair--;
        if (cap_probe) begin
          probe_ask  = 1'b0;
          probe_hold = 1'b0;
        end
        cap_id++;
        cap_stream = cap_id % N_STREAM;
        cap_taken = 0;
        cap_want <= 1'b1;
        cap_next = cap_ret_sync ? 64'h7FFF_FFFF_FFFF : cycle + $urandom_range(cap_gap_min, cap_gap_max);
      end
    end
  end

  // TEST STEPS
  function automatic bit units_busy();
    return fft_active || wr_active || pack_active || wr_queue.size() != 0 || pack_queue.size() != 0
        || free_q.size() != 0 || win_busy || sched_busy || fft_job_valid || cap_want || cap_writing
        || cap_returning || cap_ret_wait || prach_job_valid;
  endfunction

  task automatic wait_idle(input int limit);
    int waited = 0;
    while (units_busy() && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) fail("units still busy at the end of the run");
  endtask

  task automatic check_free(input string when, input int expect_free);
    run_cycles(3);
    if (free_cnt != expect_free) fail($sformatf("%0s: %0d pages free, expected %0d", when, free_cnt, expect_free));
    else $display("%0s: %0d of %0d pages free", when, free_cnt, RX_N_PAGE);
  endtask

  // Every window of the epoch finished and reached the FFT
  task automatic check_epoch_done(input string when);
    int left = 0;
    foreach (open_win[s]) left += open_win[s].size();
    if (left != 0) fail($sformatf("%0s: %0d windows never finished", when, left));
    if (finish_order.size() != 0)
      fail($sformatf("%0s: %0d finished windows never reached the FFT", when, finish_order.size()));
    if (records.size() != 0) fail($sformatf("%0s: %0d records never issued", when, records.size()));
  endtask

  task automatic run_epoch(input int warmup);
    start_epoch(warmup);
    run_to_sample(lock_n + longint'(n_frames) * frame_len + 4);
    wait_idle(300000);
    check_epoch_done("end of run");
  endtask

  task automatic configure(input string name);
    frame_sf = 1;
    n_frames = 2;
    stall_pct = 0;
    free_delay = 200;
    read_gap = 0;
    prach_on = 1'b0;
    prach_gate = 1'b0;
    tail_probe = 1'b0;
    cap_ret_sync = 1'b0;
    cap_gap_min = 4000;
    cap_gap_max = 30000;
    gate_wait = 0;
    flush_hold_ready = 1'b0;
    fft_hold = 1'b0;
    fft_allow = 0;
    stall_test = 1'b0;
    race = 1'b0;
    free_hold = 1'b0;
    for (int c = 0; c < N_CAR; c++) begin
      car_en[c] = 1'b1;
      long_lead[c] = 1'b0;
      adv[c][0] = 0;
      adv[c][1] = 0;
      for (int sf = 0; sf < N_SUBFRAME; sf++) ext_cp[c][sf] = 1'b0;
    end
    case (name)
      "adv0": ;
      "adv127": begin
        adv[0] = '{127, 127};
        adv[1] = '{127, 127};
        stall_pct = 30;
      end
      "extended": begin
        for (int sf = 0; sf < N_SUBFRAME; sf++) begin
          ext_cp[0][sf] = 1'b1;
          ext_cp[1][sf] = 1'b1;
        end
        adv[0] = '{64, 64};
        adv[1] = '{5, 5};
        long_lead = '{1'b1, 1'b1};
      end
      "carriers": begin
        frame_sf = 2;
        ext_cp[1][0] = 1'b1;
        ext_cp[0][1] = 1'b1;
        adv[0] = '{0, 0};
        adv[1] = '{127, 127};
        long_lead = '{1'b0, 1'b1};
        stall_pct = 20;
      end
      "adv_change": begin
        n_frames = 3;
        adv[0] = '{0, 127};
        adv[1] = '{127, 0};
        long_lead = '{1'b1, 1'b0};
      end
      "prach": begin
        prach_on = 1'b1;
        prach_gate = 1'b1;
        tail_probe = 1'b1;
        adv[0] = '{30, 30};
        adv[1] = '{90, 90};
        stall_pct = 10;
      end
      "prach_tail": begin
        n_frames = 1;
        prach_on = 1'b1;
        adv[0] = '{30, 30};
        adv[1] = '{90, 90};
        cap_gap_min = 2500;
        cap_gap_max = 3500;
      end
      "exhaust": begin
        n_frames = 3;
        prach_on = 1'b1;
        adv[0] = '{10, 10};
        adv[1] = '{100, 100};
      end
      "flush": begin
        n_frames = 1;
        prach_on = 1'b1;
        cap_ret_sync = 1'b1;
        read_gap = 31;
        long_lead = '{1'b1, 1'b1};
      end
      "reset": begin
        n_frames = 1;
        adv[0] = '{127, 127};
        adv[1] = '{0, 0};
      end
      "stall": begin
        n_frames = 3;
        adv[0] = '{20, 20};
        adv[1] = '{60, 60};
        stall_test = 1'b1;
      end
      "race": begin
        // Carrier 1's windows start a sample after the end of the CP, which
        // the timer never does, so that carrier 0 comes near its next window
        // one sample after carrier 1's windows end. With stream 7 last in the
        // period, carrier 0 decides in the cycle after stream 7 pushes.
        n_frames = 3;
        adv[0] = '{127, 127};
        adv[1] = '{-1, -1};
        stall_test = 1'b1;
        race = 1'b1;
      end
      default: $fatal(1, "unknown test %0s", name);
    endcase
    frame_len = frame_sf * SUBFRAME_TS;
  endtask

  // Stream beats in a random but fixed order in the period, stream 0 at
  // cycle 0 so that a beat can meet the first cycle after a reset
  task automatic choose_offsets();
    int slots[$];
    for (int k = 1; k < PERIOD; k++) slots.push_back(k);
    slots.shuffle();
    foreach (stream_at[k]) stream_at[k] = -1;
    for (int s = 0; s < N_STREAM; s++) begin
      offsets[s] = (s == 0) ? 0 : slots[s];
      if (race && s == N_STREAM - 1) offsets[s] = PERIOD - 1;
      else if (race && offsets[s] == PERIOD - 1) offsets[s] = slots[N_STREAM - 1];
    end
    for (int s = 0; s < N_STREAM; s++) stream_at[offsets[s]] = s;
  endtask

  // TESTS
  task automatic test_basic();
    run_epoch(200);
    check_free("after the run", RX_N_PAGE);
  endtask

  // Frees held for about four symbols: the pool runs dry, windows are lost,
  // and every window after the frees resume is whole again.
  task automatic test_exhaust();
    longint hold_from;
    longint hold_to;
    start_epoch(100);
    hold_from = lock_n + 3 * (NFFT + CP_NORM);
    hold_to = hold_from + 4 * (NFFT + CP_NORM);
    run_to_sample(hold_from);
    free_hold = 1'b1;
    run_to_sample(hold_to);
    free_hold = 1'b0;
    run_to_sample(lock_n + longint'(n_frames) * frame_len + 4);
    wait_idle(300000);
    check_epoch_done("end of run");
    $display("lost jobs %0d, overrun events %0d, fewest free pages %0d", jobs_lost, overruns, free_min);
    if (free_min != 0) fail("the pool never ran dry while frees were held");
    if (jobs_lost == 0) fail("no window was lost");
    if (lost_late != 0) fail($sformatf("%0d windows lost in the last frame", lost_late));
    check_free("after the run", RX_N_PAGE);
  endtask

  // The FFT takes nothing for several symbols, so the symbol queue fills and
  // whole records are refused. It then takes five jobs while still held,
  // which leaves room for one carrier's record but not the other's, and
  // finally takes jobs freely again. The pool runs dry on the way, so some
  // admitted windows are lost too. Every record of the last frame must be
  // admitted and whole.
  task automatic test_stall();
    longint hold_from;
    longint sym_len;
    int     good_before;
    sym_len = NFFT + CP_NORM;
    start_epoch(100);
    hold_from = lock_n + 2 * sym_len;
    run_to_sample(hold_from);
    fft_hold = 1'b1;
    if (race) begin
      // Once a symbol is refused on both carriers, the FFT takes jobs until
      // six are held. The next symbol is admitted on both carriers and fills
      // the queue to 13 behind the output register, so that carrier 0 then
      // decides, in the cycle after carrier 1's last push, with one entry
      // too few.
      while (refused_records < 2 && n < hold_from + 8 * sym_len) step();
      fft_allow = model_pushed - model_taken - 6;
      while (refused_records < 4 && n < hold_from + 16 * sym_len) step();
      if (refused_records < 4) fail("the queue never filled again");
      fft_hold = 1'b0;
    end else begin
      run_to_sample(hold_from + 5 * sym_len);
      fft_allow = 5;
      run_to_sample(hold_from + 8 * sym_len);
      if (fft_allow != 0) fail($sformatf("the FFT took only %0d of its five jobs while held", 5 - fft_allow));
      fft_hold = 1'b0;
    end
    good_before = jobs_good;
    run_to_sample(lock_n + longint'(n_frames) * frame_len + 4);
    wait_idle(300000);
    check_epoch_done("end of run");
    $display("stall: %0d records refused (%0d windows), %0d symbols with one carrier refused, %0d lost jobs, %0d overrun events",
             refused_records, refused_windows, partial_symbols(), jobs_lost, overruns);
    if (refused_records < 4) fail($sformatf("only %0d records refused", refused_records));
    if (refused_windows != int'(N_ANT) * refused_records)
      fail($sformatf("%0d windows refused for %0d records", refused_windows, refused_records));
    $display("stall: %0d decisions in the cycle after a push, %0d of them one entry short", race_decisions,
             race_tight);
    if (race && race_tight == 0) fail("no decision one entry short in the cycle after a push");
    if (!race && partial_symbols() == 0) fail("no symbol with one carrier admitted and the other refused");
    if (refused_late != 0 || lost_late != 0)
      fail($sformatf("%0d records refused and %0d windows lost in the last frame", refused_late, lost_late));
    if (jobs_good - good_before < 8 * sym_count(1'b0))
      fail($sformatf("%0d good jobs after the stall", jobs_good - good_before));
    check_free("after the run", RX_N_PAGE);
  endtask

  // Raises the flush in the middle of a period and holds it until the
  // window unit and the scheduler are idle. Frees wait meanwhile, so the pool
  // must then hold every page but those of the jobs the FFT took.
  task automatic flush_start(output int held);
    run_cycles($urandom_range(1, PERIOD - 1));
    flush <= 1'b1;
    free_hold = 1'b1;
    records_on = 1'b0;
    aligned_on = 1'b0;
    held = 0;
    while (held < 4 || win_busy || sched_busy || prach_ret_valid) begin
      step();
      held++;
      if (held > 100000) begin
        fail("flush never finished");
        break;
      end
    end
    $display("flush: %0d jobs queued, %0d windows open, %0d spares, units idle after %0d cycles",
             queued_at_flush, open_at_flush, spares_at_flush, held);
    if (queued_at_flush < PAGES_PER_SYM - 1) fail($sformatf("only %0d jobs queued at the flush", queued_at_flush));
    if (open_at_flush < 8) fail($sformatf("only %0d windows open at the flush", open_at_flush));
    check_free("units idle in the flush", RX_N_PAGE - model_pages);
  endtask

  // The flush ends once the FFT has finished and every page is back
  task automatic flush_end(input int held);
    free_hold = 1'b0;
    fft_hold = 1'b0;
    while (held < RX_FLUSH_DRAIN || units_busy()) begin
      step();
      held++;
    end
    if (pushes_in_flush != 0) fail($sformatf("%0d jobs pushed during the flush", pushes_in_flush));
    sym_waiting.delete();
    flush <= 1'b0;
    check_free("after the flush", RX_N_PAGE);
  endtask

  // First flush: jobs queue while the FFT reads one slowly, and the flush
  // comes in the middle of the next windows, a few samples before their
  // fourth page is needed, so that every stream holds a spare page. Second
  // flush: the FFT is idle and ready throughout, so no queued job may reach
  // it. A last lock then runs normally.
  task automatic test_flush();
    int held;
    int good_before;
    start_epoch(100);
    while (!fft_active) step();
    fft_hold = 1'b1;
    run_to_sample(lock_n + CP_NORM_FIRST + NFFT + CP_NORM + 3 * PAGE_WORDS - 6);
    flush_start(held);
    if (spares_at_flush < 8) fail($sformatf("only %0d spare pages held at the flush", spares_at_flush));
    // the job in the FFT may have returned the pages it does not keep
    if (!fft_active || model_pages < rd_job.keep) fail("no job in the FFT during the flush");
    $display("flush: PRACH returns offered with a window return in %0d cycles", ret_meets);
    if (ret_meets == 0) fail("no PRACH return met a window return");
    flush_end(held);

    read_gap = 0;
    start_epoch(60);
    run_to_sample(lock_n + CP_NORM_FIRST + NFFT - 1);
    fft_hold = 1'b1;
    run_to_sample(lock_n + CP_NORM_FIRST + NFFT + CP_NORM + 900);
    flush_hold_ready = 1'b1;
    flush_start(held);
    flush_hold_ready = 1'b0;
    flush_end(held);

    good_before = jobs_good;
    run_epoch(300);
    if (jobs_good - good_before != 8 * sym_count(1'b0))
      fail($sformatf("%0d good jobs after the flush, expected %0d", jobs_good - good_before, 8 * sym_count(1'b0)));
    check_free("after the last lock", RX_N_PAGE);
  endtask

  // Reset in the middle of windows and FFT reads, a beat with the frame
  // start and a record in the first cycle after it, then a full run.
  task automatic test_reset();
    int good_before;
    start_epoch(50);
    run_to_sample(lock_n + 3 * (NFFT + CP_NORM) + 900);
    run_cycles($urandom_range(0, PERIOD - 1));
    if (!fft_active || win_busy == 0 || free_cnt > RX_N_PAGE - 2 * PAGES_PER_SYM)
      fail("reset comes with no traffic in flight");
    rst_n <= 1'b0;
    driving = 1'b0;
    records_on = 1'b0;
    rec_valid <= 1'b0;
    beat <= '0;
    repeat (4) @(posedge clk);
    if (free_cnt != RX_N_PAGE || free_min != RX_N_PAGE || fft_job_valid || page_ready || win_job_valid || win_we
        || win_take || win_ret_valid || win_busy || sched_busy)
      fail("outputs active or status not cleared in reset");
    rst_n <= 1'b1;
    good_before = jobs_good;
    phase = 0;
    start_epoch(0);
    run_to_sample(lock_n + longint'(n_frames) * frame_len + 4);
    wait_idle(300000);
    check_epoch_done("end of run after the reset");
    if (jobs_good - good_before != 8 * sym_count(1'b0))
      fail($sformatf("%0d good jobs after the reset, expected %0d", jobs_good - good_before, 8 * sym_count(1'b0)));
    check_free("after the run", RX_N_PAGE);
  endtask

  // Windows open when the flush is raised
  always @(posedge clk) begin
    if (rst_n && flush && !flush_q) begin
      open_at_flush = $countones(u_win.open_r);
      spares_at_flush = $countones(u_win.u_pages.spare_valid_r);
    end
    flush_q <= flush;
  end

  initial begin
    errors = 0;
    cycle = 0;
    epoch = 0;
    sfn_base = 0;
    rec_count = 0;
    jobs_good = 0;
    jobs_lost = 0;
    jobs_prach = 0;
    overruns = 0;
    cap_id = 0;
    cap_returned = 0;
    gate_hits = 0;
    tail_holds = 0;
    tail_starts = 0;
    tail_clear_starts = 0;
    tail_ready = 0;
    probe_hold = 1'b0;
    probe_ask = 1'b0;
    tail_prev = 1'b0;
    flush_recent = 1'b0;
    foreach (tail_open[s]) tail_open[s] = 1'b0;
    tail_off = 1'b0;
    ret_meets = 0;
    lost_late = 0;
    pushes_in_flush = 0;
    refused_records = 0;
    refused_windows = 0;
    refused_late = 0;
    race_decisions = 0;
    race_tight = 0;
    room_checks = 0;
    arm_blackout = 1'b0;
    model_clear();
    open_at_flush = 0;
    queued_at_flush = 0;
    driving = 1'b0;
    records_on = 1'b0;
    aligned_on = 1'b0;
    phase = 0;
    n = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "adv0";
    configure(test_name);
    choose_offsets();
    rst_n = 1'b0;
    flush = 1'b0;
    beat = '0;
    rec_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    case (test_name)
      "exhaust": test_exhaust();
      "flush": test_flush();
      "reset": test_reset();
      "stall", "race": test_stall();
      default: test_basic();
    endcase
    $display("%0s: %0d cycles, %0d records, %0d good jobs, %0d lost, %0d PRACH jobs, %0d captures returned",
             test_name, cycle, rec_count, jobs_good, jobs_lost, jobs_prach, cap_returned);
    $display("%0s: fewest free pages %0d of %0d, high-water %0d, %0d pages returned by the FFT", test_name, free_min,
             RX_N_PAGE, RX_N_PAGE - free_min, fft_returns);
    if (jobs_good == 0) fail("no job checked");
    if (fft_returns == 0) fail("no page returned by the FFT");
    if (test_name != "exhaust" && !stall_test && jobs_lost != 0)
      fail($sformatf("%0d windows lost with pages to spare", jobs_lost));
    if (!stall_test && refused_records != 0)
      fail($sformatf("%0d records refused with the queue flowing", refused_records));
    if (overruns != jobs_lost + int'(N_ANT) * refused_records)
      fail($sformatf("%0d overrun events for %0d lost jobs and %0d refused records", overruns, jobs_lost,
                     refused_records));
    $display("%0s: %0d free-entry checks of the symbol queue", test_name, room_checks);
    if (room_checks == 0) fail("the symbol queue's free entries were never checked");
    if (prach_on && !cap_ret_sync && jobs_prach == 0) fail("no PRACH job checked");
    if (prach_on && !cap_ret_sync) begin
      $display("%0s: %0d cycles with a PRACH job held in a window's tail", test_name, tail_holds);
      if (tail_holds == 0) fail("no PRACH job was held in a window's tail");
      $display("%0s: %0d PRACH jobs started outside a window's tail, %0d inside", test_name, tail_clear_starts,
               tail_starts);
    end
    if (tail_probe) begin
      $display("%0s: %0d PRACH jobs pushed in a window's tail with no job ahead and the FFT idle", test_name,
               tail_ready);
      if (tail_ready == 0) fail("no PRACH job was pushed in a window's tail with the FFT idle");
    end
    if (prach_gate) begin
      $display("%0s: %0d PRACH jobs taken just after a symbol push with another PRACH job waiting", test_name,
               gate_hits);
      if (gate_hits == 0) fail("the PRACH gate never met a symbol push");
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #40000000;
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
