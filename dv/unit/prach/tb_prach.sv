`timescale 1ns / 1ps

// Unit testbench of tba_prach: streams in the DDC cadence and occasion records in, each job's samples logged for the model check.
module tb_prach;
  import tba_pkg::*;
  import tba_rx_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real STREAM_RATE = 30.72e6;
  localparam int unsigned SEQ_LEN = 1024;
  localparam int unsigned SEQ_TS = 24576;
  localparam int unsigned LEAD = 10;  // stream samples from a record to its first CP sample
  localparam int unsigned TAIL = 600;  // stream samples logged after a sequence ends
  localparam longint unsigned WATCHDOG = 8_000_000;
  localparam int unsigned ROOM_W = $clog2(RX_PRACH_QUEUE + 1);

  // DUT
  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 flush = 1'b0;
  logic                 lock = 1'b0;
  rx_beat_t             beat = '0;
  logic                 occ_valid = 1'b0;
  prach_rec_t           occ = '0;
  logic [ROOM_W-1:0]    prach_room = ROOM_W'(RX_PRACH_QUEUE);
  logic                 take;
  logic                 page_ready = 1'b0;
  logic [RX_PAGE_W-1:0] page = '0;
  logic                 ret_valid;
  logic [RX_PAGE_W-1:0] ret_page;
  logic                 ret_ready = 1'b0;
  logic                 pool_we;
  logic [RX_PAGE_W-1:0] pool_page;
  logic [          7:0] pool_addr;
  cplx16_t              pool_wdata;
  logic                 pool_wready = 1'b1;
  logic                 job_valid;
  rx_job_t              job;
  logic                 busy;
  rx_evt_t              evt;

  always #1 clk = ~clk;

  tba_prach u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_lock       (lock),
      .i_beat       (beat),
      .i_occ_valid  (occ_valid),
      .i_occ        (occ),
      .i_prach_room (prach_room),
      .o_take       (take),
      .i_page_ready (page_ready),
      .i_page       (page),
      .o_ret_valid  (ret_valid),
      .o_ret_page   (ret_page),
      .i_ret_ready  (ret_ready),
      .o_pool_we    (pool_we),
      .o_pool_page  (pool_page),
      .o_pool_addr  (pool_addr),
      .o_pool_wdata (pool_wdata),
      .i_pool_wready(pool_wready),
      .o_job_valid  (job_valid),
      .o_job        (job),
      .o_busy       (busy),
      .o_evt        (evt)
  );

  // OCCASION SHAPE (TS 36.211)
  function automatic int cp_len(int format);
    case (format)
      0: return 3168;
      1: return 21024;
      2: return 6240;
      3: return 21024;
      default: return 448;
    endcase
  endfunction

  function automatic int reps_of(int format);
    return (format == 2 || format == 3) ? 2 : 1;
  endfunction

  function automatic int seq_ts(int format);
    return (format == 4) ? 4096 : SEQ_TS;
  endfunction

  // Format 4 starts 4,832 Ts before the end of its S subframe
  function automatic int start_in_sf(int format);
    return (format == 4) ? SUBFRAME_TS - 4832 : 0;
  endfunction

  function automatic logic [31:0] nco_word(real freq);
    real turns;
    turns = freq / STREAM_RATE;
    turns = turns - $floor(turns);
    return 32'(longint'($floor(turns * 4294967296.0 + 0.5)));
  endfunction

  function automatic prach_rec_t make_rec(bit car, int format, int sf, int sfn, real nco_hz,
                                          logic [10:0] shift);
    prach_rec_t rec;
    rec                = '0;
    rec.car            = car;
    rec.sfn            = 10'(sfn);
    rec.subframe       = 4'(sf);
    rec.cfg.en         = 1'b1;
    rec.cfg.format     = 3'(format);
    rec.cfg.sf_mask    = N_SUBFRAME'(1 << sf);
    rec.cfg.nco_freq   = nco_word(nco_hz);
    rec.cfg.fft_shift  = shift;
    rec.seq_start      = TS_IDX_W'(sf * SUBFRAME_TS + start_in_sf(format) + cp_len(format));
    return rec;
  endfunction

  // STIMULUS SETTINGS
  typedef enum int {
    WAVE_TONES,
    WAVE_NOISE,
    WAVE_ZC,
    WAVE_FULL
  } wave_e;

  string   test_name;
  wave_e   wave = WAVE_TONES;
  int      amplitude = 3000;
  real     tone_freq[N_STREAM][4];  // Hz in the stream band
  real     tone_amp[N_STREAM][4];  // LSB
  real     zc_offset[N_CAR];  // Hz, where the ZC-like sequence sits
  bit      driving = 1'b0;
  bit      release_req = 1'b0;  // end the reset at the next edge
  bit      occ_at_release = 1'b0;  // the first plan leaves in the first cycle after the reset
  bit      aligned_now = 1'b0;
  longint  frame_first = 0;  // stream sample of the latest frame start
  longint  sample_j = 0;  // stream sample of the current round
  int      ph = 0;  // cycle in the 16-cycle round, stream s at 2s
  cplx16_t round_iq[N_STREAM];
  bit      round_sof;
  bit      round_aligned;
  int      round_idx;

  // Planned records and the sample windows to log
  typedef struct {
    longint     issue_j;
    prach_rec_t rec;
  } plan_t;

  plan_t  plans[$];
  longint log_from[$];
  longint log_to[$];
  longint last_end = 0;

  int fd = 0;
  int errors = 0;
  // Edge k is the k-th rising clock edge; every process sees the same number
  function automatic longint unsigned edge_now();
    return longint'(($time + 1) / 2);
  endfunction


  function automatic int clamp16(real value);
    int v;
    v = $rtoi(value + ((value < 0.0) ? -0.5 : 0.5));
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v;
  endfunction

  function automatic cplx16_t stream_value(int s, longint j);
    real     ri;
    real     rq;
    cplx16_t x;
    ri = 0.0;
    rq = 0.0;
    case (wave)
      WAVE_NOISE: begin
        ri = real'(int'($urandom_range(2 * amplitude)) - amplitude);
        rq = real'(int'($urandom_range(2 * amplitude)) - amplitude);
      end
      WAVE_ZC: begin
        // Zadoff-Chu-like: root 129 of length 839, one value per 1.28 Msps
        // sample, carried at the carrier's offset, plus light noise
        longint k;
        real    angle;
        k     = (j / 24) % 839;
        angle = -PI * 129.0 * real'(k * (k + 1)) / 839.0 +
            2.0 * PI * zc_offset[s % 2] / STREAM_RATE * real'(j);
        ri    = real'(amplitude) * $cos(angle) + real'(int'($urandom_range(200)) - 100);
        rq    = real'(amplitude) * $sin(angle) + real'(int'($urandom_range(200)) - 100);
      end
      default: begin
        for (int t = 0; t < 4; t++) begin
          real angle;
          angle = 2.0 * PI * tone_freq[s][t] / STREAM_RATE * real'(j);
          ri += tone_amp[s][t] * $cos(angle);
          rq += tone_amp[s][t] * $sin(angle);
        end
      end
    endcase
    x.i = 16'(clamp16(ri));
    x.q = 16'(clamp16(rq));
    return x;
  endfunction

  function automatic bit logging(longint j);
    for (int k = 0; k < log_from.size(); k++) begin
      if (j >= log_from[k] && j <= log_to[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // BEAT AND RECORD DRIVER
  always @(posedge clk) begin
    beat      <= '0;
    occ_valid <= 1'b0;
    if (driving) begin
      if (ph == 0) begin
        round_aligned = aligned_now && (sample_j >= frame_first);
        round_idx     = round_aligned ? int'((sample_j - frame_first) % FRAME_TS) : 0;
        round_sof     = round_aligned && (round_idx == 0);
        for (int s = 0; s < N_STREAM; s++) round_iq[s] = stream_value(s, sample_j);
        if (fd != 0 && logging(sample_j)) begin
          $fwrite(fd, "B %0d %0d %0d %0d %0d", sample_j, edge_now(), round_idx, round_sof,
                  round_aligned);
          for (int s = 0; s < N_STREAM; s++) begin
            int vi;
            int vq;
            vi = int'(round_iq[s].i);
            vq = int'(round_iq[s].q);
            $fwrite(fd, " %0d %0d", vi, vq);
          end
          $fwrite(fd, "\n");
        end
      end
      if (release_req) begin
        rst_n <= 1'b1;
        release_req = 1'b0;
        if (fd != 0) $fdisplay(fd, "r %0d", edge_now());
        if (occ_at_release && plans.size() > 0) begin
          occ_valid <= 1'b1;
          occ       <= plans[0].rec;
          log_record(plans[0].rec, sample_j, edge_now());
          void'(plans.pop_front());
          occ_at_release = 1'b0;
        end
      end
      if (ph % 2 == 0) begin
        rx_beat_t next;
        next.valid   = 1'b1;
        next.stream  = STREAM_W'(ph / 2);
        next.sof     = round_sof;
        next.aligned = round_aligned;
        next.iq      = round_iq[ph/2];
        beat <= next;
      end else if (rst_n && !occ_at_release && plans.size() > 0 && plans[0].issue_j <= sample_j)
          begin
        occ_valid <= 1'b1;
        occ       <= plans[0].rec;
        log_record(plans[0].rec, sample_j, edge_now());
        void'(plans.pop_front());
      end
      ph = (ph + 1) % 16;
      if (ph == 0) sample_j++;
    end
  end

  function automatic void log_record(prach_rec_t rec, longint j, longint unsigned at_edge);
    if (fd != 0) begin
      $fdisplay(fd, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", at_edge, j, rec.car,
                rec.sfn, rec.subframe, rec.cfg.en, rec.cfg.format, rec.cfg.even_only,
                rec.cfg.sf_mask, rec.cfg.nco_freq, rec.cfg.fft_shift, rec.seq_start);
    end
  endfunction

  // Plans a record for frame k after the latest frame start
  task automatic plan(prach_rec_t rec, int frame_k = 0);
    longint cp_j;
    longint end_j;
    plan_t  entry;
    int     at;
    cp_j  = frame_first + longint'(frame_k) * FRAME_TS + longint'(rec.seq_start) -
        cp_len(rec.cfg.format);
    end_j = cp_j + cp_len(rec.cfg.format) + reps_of(rec.cfg.format) * seq_ts(rec.cfg.format) + TAIL;
    entry.issue_j = cp_j - LEAD;
    entry.rec     = rec;
    at = plans.size();
    for (int k = 0; k < plans.size(); k++) begin
      if (plans[k].issue_j > entry.issue_j) begin
        at = k;
        break;
      end
    end
    plans.insert(at, entry);
    log_from.push_back(entry.issue_j);
    log_to.push_back(end_j);
    if (end_j > last_end) last_end = end_j;
  endtask

  // PAGE ALLOCATOR, POOL AND JOB CONSUMER
  typedef enum int {
    PG_FREE,
    PG_HELD,
    PG_JOB
  } page_state_e;

  page_state_e     pg_state[RX_N_PAGE];
  bit              pg_written[RX_N_PAGE][PAGE_WORDS];
  cplx16_t         pool_mem[RX_N_PAGE][PAGE_WORDS];
  int              free_q[$];
  longint unsigned release_at[$];
  int              release_page[$];
  int              n_pages = RX_N_PAGE;
  int              ready_pct = 80;
  int              ret_pct = 80;
  int              release_min = 200;
  int              release_max = 3000;
  bit              port_strict = 1'b0;  // the window unit writes in every other cycle
  bit              win_busy = 1'b0;
  bit              in_flush = 1'b0;
  longint unsigned flush_edge = 0;
  int              jobs_seen = 0;
  int              lost_seen = 0;
  int              writes_seen = 0;
  int              waits_seen = 0;

  // PRACH JOB QUEUE
  // The scheduler's queue of RX_PRACH_QUEUE jobs, emptied by an FFT that
  // takes a job about every 2,048 cycles unless held. The free entries come
  // from a register of the count, as in the scheduler, so a push shows two
  // cycles later.
  int              queued = 0;
  bit              fft_hold = 1'b0;
  longint unsigned fft_next = 0;
  int              pops_seen = 0;
  int              most_queued = 0;

  task automatic reset_pages(int count);
    n_pages = count;
    free_q.delete();
    release_at.delete();
    release_page.delete();
    for (int p = 0; p < RX_N_PAGE; p++) begin
      pg_state[p] = PG_FREE;
      if (p < count) free_q.push_back(p);
    end
    // A random order, so page numbers do not follow the takes
    free_q.shuffle();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      page_ready <= 1'b0;
      ret_ready  <= 1'b0;
      pool_wready <= 1'b1;
      prach_room <= ROOM_W'(RX_PRACH_QUEUE);
      queued = 0;
    end else begin
      // Job queue: free entries, then this cycle's push and pop
      begin
        bit pop;
        pop = !fft_hold && queued > 0 && edge_now() >= fft_next;
        prach_room <= ROOM_W'(int'(RX_PRACH_QUEUE) - queued);
        if (job_valid === 1'b1 && queued == int'(RX_PRACH_QUEUE) && !pop) begin
          errors++;
          $error("edge %0d: job pushed into a full queue of %0d", edge_now(), RX_PRACH_QUEUE);
        end
        if (job_valid === 1'b1) queued++;
        if (pop) begin
          queued--;
          pops_seen++;
          fft_next = edge_now() + 2048 + $urandom_range(200);
          if (fd != 0) $fdisplay(fd, "C %0d", edge_now());
        end
        if (queued > most_queued) most_queued = queued;
      end

      // Page take
      if (take === 1'b1) begin
        if (!page_ready || free_q.size() == 0 || int'(page) != free_q[0]) begin
          errors++;
          $error("edge %0d: take of page %0d that was not offered", edge_now(), page);
        end else begin
          void'(free_q.pop_front());
          pg_state[page] = PG_HELD;
          for (int w = 0; w < PAGE_WORDS; w++) pg_written[page][w] = 1'b0;
          if (fd != 0) $fdisplay(fd, "P %0d %0d", edge_now(), page);
        end
      end

      // Page return
      if (ret_valid === 1'b1 && ret_ready) begin
        if (pg_state[ret_page] != PG_HELD) begin
          errors++;
          $error("edge %0d: return of page %0d that the unit does not hold", edge_now(), ret_page);
        end else begin
          pg_state[ret_page] = PG_FREE;
          free_q.push_back(int'(ret_page));
          if (fd != 0) $fdisplay(fd, "Q %0d %0d", edge_now(), ret_page);
        end
      end

      // Pool write
      if (pool_we === 1'b1 && pool_wready) begin
        writes_seen++;
        if (in_flush && edge_now() > flush_edge + 2) begin
          errors++;
          $error("edge %0d: pool write during a flush", edge_now());
        end
        if (pg_state[pool_page] != PG_HELD) begin
          errors++;
          $error("edge %0d: write of page %0d that the unit does not hold", edge_now(), pool_page);
        end else begin
          pool_mem[pool_page][pool_addr]   = pool_wdata;
          pg_written[pool_page][pool_addr] = 1'b1;
        end
      end
      if (pool_we === 1'b1 && !pool_wready) waits_seen++;

      // Job
      if (job_valid === 1'b1) begin
        check_job();
      end

      // Events
      if (evt !== '0) begin
        if ($isunknown(evt)) begin
          errors++;
          $error("edge %0d: unknown event bits", edge_now());
        end else if (fd != 0) begin
          rx_evt_t other;
          other            = evt;
          other.prach_skip = 1'b0;
          other.overrun    = 1'b0;
          other.sat_prach  = 1'b0;
          $fdisplay(fd, "E %0d %0d %0d %0d %0d", edge_now(), evt.prach_skip, evt.overrun,
                    evt.sat_prach, other != '0);
        end
      end

      // Released job pages
      for (int k = release_at.size() - 1; k >= 0; k--) begin
        if (release_at[k] <= edge_now()) begin
          pg_state[release_page[k]] = PG_FREE;
          free_q.push_back(release_page[k]);
          release_at.delete(k);
          release_page.delete(k);
        end
      end

      page_ready <= (free_q.size() > 0) && ($urandom_range(99) < ready_pct);
      page       <= (free_q.size() > 0) ? RX_PAGE_W'(free_q[0]) : '0;
      ret_ready  <= ($urandom_range(99) < ret_pct);
      // The window unit owns the port in at most one cycle of two
      win_busy = !win_busy && (port_strict || $urandom_range(1) == 1);
      pool_wready <= !win_busy;
    end
    if ($isunknown({take, ret_valid, pool_we, job_valid, busy}) && rst_n) begin
      errors++;
      $error("edge %0d: unknown output handshake", edge_now());
    end
    if (edge_now() > WATCHDOG) $fatal(1, "RESULT: FAIL (watchdog)");
  end

  task automatic check_job();
    jobs_seen++;
    if (in_flush && edge_now() > flush_edge + 2) begin
      errors++;
      $error("edge %0d: job during a flush", edge_now());
    end
    if (!job.prach || job.comp || job.cp_ext || job.last_of_sf || job.sat ||
        job.pages[PAGES_PER_SYM-1:PRACH_PAGES] != '0) begin
      errors++;
      $error("edge %0d: job fields outside a PRACH job", edge_now());
    end
    if (fd != 0) begin
      $fwrite(fd, "J %0d %0d %0d %0d %0d %0d %0d %0d", edge_now(), job.stream, job.lost, job.sfn,
              job.subframe, job.symbol, job.n_rb, job.fft_shift);
      for (int k = 0; k < PRACH_PAGES; k++) $fwrite(fd, " %0d", job.pages[k]);
      $fwrite(fd, "\n");
    end
    if (job.lost) begin
      lost_seen++;
      if (job.pages != '0) begin
        errors++;
        $error("edge %0d: lost job with pages", edge_now());
      end
      return;
    end
    for (int k = 0; k < PRACH_PAGES; k++) begin
      int p;
      p = int'(job.pages[k]);
      if (pg_state[p] != PG_HELD) begin
        errors++;
        $error("edge %0d: job page %0d is not held by the unit", edge_now(), p);
        continue;
      end
      for (int w = 0; w < PAGE_WORDS; w++) begin
        if (!pg_written[p][w]) begin
          errors++;
          $error("edge %0d: job page %0d word %0d never written", edge_now(), p, w);
          break;
        end
      end
      pg_state[p] = PG_JOB;
      release_at.push_back(edge_now() + longint'($urandom_range(release_max, release_min)));
      release_page.push_back(p);
    end
    if (fd != 0) begin
      $fwrite(fd, "D");
      for (int k = 0; k < PRACH_PAGES; k++) begin
        for (int w = 0; w < PAGE_WORDS; w++) begin
          cplx16_t word;
          int      vi;
          int      vq;
          word = pool_mem[job.pages[k]][w];
          vi   = int'(word.i);
          vq   = int'(word.q);
          $fwrite(fd, " %0d %0d", vi, vq);
        end
      end
      $fwrite(fd, "\n");
    end
  endtask

  // SEQUENCE HELPERS
  task automatic wait_sample(longint j);
    while (sample_j < j) @(posedge clk);
  endtask

  task automatic wait_edges(int count);
    repeat (count) @(posedge clk);
  endtask

  // A new frame start k samples from now, with unaligned samples before it
  task automatic new_frame(int k);
    frame_first = sample_j + k;
    aligned_now = 1'b1;
  endtask

  task automatic set_tones(int s, real nco_hz, real level);
    // Two in the preamble band, one just outside it and one that folds into it
    tone_freq[s][0] = nco_hz + 311.0e3 - 17.5e3 * real'(s);
    tone_freq[s][1] = nco_hz - 488.0e3 + 6.1e3 * real'(s);
    tone_freq[s][2] = nco_hz + 1.28e6 + 150.0e3;
    tone_freq[s][3] = nco_hz + 7.68e6 - 200.0e3;
    tone_amp[s][0]  = level;
    tone_amp[s][1]  = level * 0.6;
    tone_amp[s][2]  = level * 0.8;
    tone_amp[s][3]  = level * 0.7;
  endtask

  task automatic do_flush();
    in_flush   = 1'b1;
    flush_edge = edge_now();
    if (fd != 0) $fdisplay(fd, "F %0d", edge_now());
    flush <= 1'b1;
    wait_edges(4);
    while (busy) @(posedge clk);
    wait_edges(8);
    if (busy) begin
      errors++;
      $error("busy rose again during the flush");
    end
    for (int p = 0; p < RX_N_PAGE; p++) begin
      if (pg_state[p] == PG_HELD) begin
        errors++;
        $error("page %0d still held by the unit after the flush", p);
      end
    end
    flush <= 1'b0;
    queued = 0;
    if (fd != 0) $fdisplay(fd, "Z %0d", edge_now());
    @(posedge clk);
    in_flush = 1'b0;
    if (fd != 0) $fdisplay(fd, "G %0d", edge_now());
  endtask

  task automatic do_lock();
    if (fd != 0) $fdisplay(fd, "L %0d", edge_now());
    lock <= 1'b1;
    @(posedge clk);
    lock <= 1'b0;
    aligned_now = 1'b0;
  endtask

  task automatic finish_run();
    longint unsigned quiet;
    wait_sample(last_end);
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet = busy ? 0 : quiet + 1;
    end
    driving = 1'b0;
    // Every page the unit took is free again once the jobs' pages are released
    for (int k = 0; k < release_at.size(); k++) release_at[k] = 0;
    wait_edges(3);
    if (free_q.size() != n_pages) begin
      errors++;
      $error("%0d of %0d pages free at the end", free_q.size(), n_pages);
    end
  endtask

  // TESTS
  initial begin
    string      dir;
    real        nco0;
    real        nco1;
    prach_rec_t rec;

    if (!$value$plusargs("test=%s", test_name)) test_name = "format0";
    if ($value$plusargs("capture_dir=%s", dir) && dir != "") begin
      fd = $fopen({dir, "/prach_capture.txt"}, "w");
      if (fd == 0) $fatal(1, "RESULT: FAIL (cannot write %s)", dir);
      $fdisplay(fd, "T %s", test_name);
      $fdisplay(fd, "K %0d", RX_PRACH_QUEUE);
    end

    reset_pages(RX_N_PAGE);
    nco0 = -3.3e6;
    nco1 = 5.95e6;
    for (int s = 0; s < N_STREAM; s++) set_tones(s, (s % 2 == 0) ? nco0 : nco1, 2500.0 + 300.0 * s);
    zc_offset[0] = nco0 - 520.0e3 + 419.0 * 1250.0;
    zc_offset[1] = nco1 - 520.0e3 + 300.0 * 1250.0;

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    driving = 1'b1;
    new_frame(40);

    case (test_name)
      "format0": begin
        // Both carriers in subframe 0, the occasion's first CP sample on the first frame start
        plan(make_rec(0, 0, 0, 12, nco0, 11'h2AD));
        plan(make_rec(1, 0, 0, 12, nco1, 11'h155));
      end
      "format1": begin
        wave      = WAVE_NOISE;
        amplitude = 9000;
        plan(make_rec(0, 1, 0, 100, nco0, 11'h0F0));
        plan(make_rec(1, 1, 0, 100, nco1, 11'h70F));
      end
      "format2": begin
        wave      = WAVE_ZC;
        amplitude = 6000;
        plan(make_rec(1, 2, 1, 7, nco1, 11'h3C3));
      end
      "format3": begin
        plan(make_rec(0, 3, 0, 511, nco0, 11'h001));
        plan(make_rec(1, 3, 0, 511, nco1, 11'h7FF));
      end
      "format4": begin
        wave      = WAVE_ZC;
        amplitude = 7000;
        zc_offset[0] = nco0 - 521.0e3 + 60.0 * 7500.0;
        zc_offset[1] = nco1 + 100.0e3;
        plan(make_rec(0, 4, 1, 33, nco0, 11'h2AD));
        plan(make_rec(1, 4, 1, 33, nco1, 11'h2AA));
      end
      "mixed": begin
        // Format 4 on carrier 0 runs its capture while carrier 1's format 0 one
        // does, so decimator outputs and format 4 samples meet at the pool port
        port_strict = 1'b1;
        plan(make_rec(0, 4, 0, 2, nco0, 11'h111));
        plan(make_rec(1, 0, 0, 2, nco1, 11'h222));
      end
      "queue": begin
        // The FFT takes no PRACH job for five subframes. Carrier 1's format 0
        // occasion is admitted, then repetition 0 of carrier 0's format 2 one
        // beside its promise. Later repetitions find the queued and promised
        // jobs and are refused once the queue is full (with eight entries
        // already repetition 1 of the format 2 occasion). Once the FFT takes
        // jobs again both carriers are captured.
        wave      = WAVE_NOISE;
        amplitude = 4000;
        fft_hold  = 1'b1;
        plan(make_rec(1, 0, 0, 50, nco1, 11'h2AD));
        plan(make_rec(0, 2, 0, 50, nco0, 11'h155));
        plan(make_rec(1, 0, 2, 50, nco1, 11'h0F0));
        plan(make_rec(0, 0, 3, 50, nco0, 11'h2AA));
        plan(make_rec(1, 0, 4, 50, nco1, 11'h111));
        plan(make_rec(0, 0, 6, 50, nco0, 11'h2AA));
        plan(make_rec(1, 1, 6, 50, nco1, 11'h3C3));
        wait_sample(frame_first + 5 * SUBFRAME_TS + 9000);
        if (queued != int'(RX_PRACH_QUEUE)) begin
          errors++;
          $error("%0d jobs queued while the FFT was held, expected a full queue", queued);
        end
        fft_hold = 1'b0;
      end
      "skip": begin
        // Format 1 lasts 45,600 Ts, so the occasion in subframe 1 meets it and is
        // skipped, and the one in subframe 2, with other settings, is taken
        plan(make_rec(0, 1, 0, 40, nco0, 11'h2AD));
        plan(make_rec(0, 1, 1, 40, nco0 + 1.0e6, 11'h0AA));
        rec = make_rec(0, 0, 2, 40, nco0 - 0.75e6, 11'h3F0);
        plan(rec);
        set_tones(0, nco0 - 0.75e6, 2000.0);
      end
      "exhaust": begin
        // Twelve pages for eight streams that need twenty at a time
        reset_pages(12);
        release_min = 20000;
        release_max = 60000;
        wave        = WAVE_NOISE;
        amplitude   = 4000;
        plan(make_rec(0, 2, 0, 3, nco0, 11'h2AD));
        plan(make_rec(1, 0, 0, 3, nco1, 11'h2AD));
      end
      "flush": begin
        // Flush in the second repetition of format 3, then a lock, a new frame
        // and a format 0 occasion on each carrier
        plan(make_rec(0, 3, 0, 9, nco0, 11'h2AD));
        plan(make_rec(1, 3, 0, 9, nco1, 11'h2AD));
        wait_sample(frame_first + 21024 + SEQ_TS + 5000);
        do_flush();
        wait_edges(50);
        do_lock();
        wait_sample(sample_j + 30);
        new_frame(60);
        plan(make_rec(0, 0, 0, 10, nco0, 11'h155));
        plan(make_rec(1, 0, 0, 10, nco1, 11'h2AA));
      end
      "x2": begin
        // Format 1 and format 3 in subframe 9 run into the next frame; the next
        // occasion of carrier 0 has other settings and starts in that frame
        wave      = WAVE_NOISE;
        amplitude = 5000;
        plan(make_rec(0, 1, 9, 20, nco0, 11'h2AD));
        plan(make_rec(1, 3, 9, 20, nco1, 11'h0F0));
        plan(make_rec(0, 0, 2, 21, nco0 + 2.2e6, 11'h7C1), 1);
      end
      "fullscale": begin
        // In-band tones near full scale saturate the output
        for (int s = 0; s < N_STREAM; s++) begin
          set_tones(s, (s % 2 == 0) ? nco0 : nco1, 0.0);
          tone_amp[s][0] = 46000.0;
          tone_freq[s][0] = ((s % 2 == 0) ? nco0 : nco1) + 30.0e3 * real'(s);
        end
        plan(make_rec(0, 4, 0, 5, nco0, 11'h2AD));
        plan(make_rec(1, 0, 0, 5, nco1, 11'h2AD));
      end
      "reset": begin
        // Reset in the middle of a capture; a record in the first cycle after it
        plan(make_rec(0, 0, 0, 1, nco0, 11'h2AD));
        plan(make_rec(1, 4, 0, 1, nco1, 11'h2AD));
        wait_sample(frame_first + 12000);
        if (fd != 0) $fdisplay(fd, "R %0d", edge_now());
        rst_n <= 1'b0;
        aligned_now = 1'b0;
        wait_edges(7);
        plans.delete();
        log_from.delete();
        log_to.delete();
        last_end = 0;
        reset_pages(RX_N_PAGE);
        frame_first = sample_j + 30;
        aligned_now = 1'b1;
        plan(make_rec(1, 0, 0, 2, nco1, 11'h1FF));
        occ_at_release = 1'b1;
        release_req    = 1'b1;
        while (release_req) @(posedge clk);
      end
      default: $fatal(1, "RESULT: FAIL (unknown test %s)", test_name);
    endcase

    finish_run();
    if (fd != 0) begin
      $fdisplay(fd, "X %0d", edge_now());
      $fclose(fd);
    end
    $display("tb_prach %s: %0d jobs, %0d lost, %0d pool writes, %0d write waits, %0d taken from the queue, at most %0d queued",
             test_name, jobs_seen, lost_seen, writes_seen, waits_seen, pops_seen, most_queued);
    if (jobs_seen == 0) begin
      errors++;
      $error("no job");
    end
    if (errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
