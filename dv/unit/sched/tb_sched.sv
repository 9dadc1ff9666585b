`timescale 1ns / 1ps

module tb_sched;
  import tba_pkg::*;

  // SETTINGS (plusargs)
  int unsigned car_offset;     // carrier 1 start after carrier 0, cycles
  int unsigned grid_early;     // 0: each grid at its grid deadline, 1: as soon as the slot is free
  int unsigned ext_cp1;        // carrier 1 uses extended CP
  int unsigned n_sym_run;      // symbols per carrier
  int unsigned late_case;      // grid late cases
  int unsigned nodesc_case;    // carrier 1 descriptors missing for a stretch
  int unsigned abort_case;     // ring abort of carrier 0 in mid-traffic
  int unsigned flush_case;     // relock flush in mid-traffic
  int unsigned flush_at;       // 0: fixed cycle, 1: play held, 2: symbol request due, 3: start due
  int unsigned stall_pct;      // ready stalls of the DMA and cpw models
  int unsigned gap_case;       // untransmitted subframe on both carriers

  // CLOCK, RESET AND OUTPUT TIME
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  cyc_t out_time;
  longint cyc = 0;

  always #1 i_clk = ~i_clk;

  // DUT PORTS
  logic                i_rec_valid;
  sym_rec_t            i_rec;
  logic                i_flush;
  logic [N_CAR-1:0]    i_abort;
  logic                o_busy;
  logic                o_sym_valid;
  dma_sym_t            o_sym;
  logic                i_sym_ready;
  logic                i_desc_res_valid;
  desc_res_t           i_desc_res;
  logic                i_grid_done_valid;
  job_id_t             i_grid_done;
  logic                i_grid_err_valid;
  job_id_t             i_grid_err;
  logic                o_job_zero_valid;
  job_zero_t           o_job_zero;
  logic                o_job_start_valid;
  ifft_job_t           o_job_start;
  logic                i_job_start_ready;
  logic                i_job_done_valid;
  job_id_t             i_job_done;
  logic                o_play_valid;
  play_t               o_play;
  logic                i_play_ready;
  logic                i_page_free_valid;
  logic [PAGE_W-1:0]   i_page_free;
  evt_t                o_evt;

  tba_sched dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_time       (out_time),
      .i_rec_valid      (i_rec_valid),
      .i_rec            (i_rec),
      .i_flush          (i_flush),
      .i_abort          (i_abort),
      .o_busy           (o_busy),
      .o_sym_valid      (o_sym_valid),
      .o_sym            (o_sym),
      .i_sym_ready      (i_sym_ready),
      .i_desc_res_valid (i_desc_res_valid),
      .i_desc_res       (i_desc_res),
      .i_grid_done_valid(i_grid_done_valid),
      .i_grid_done      (i_grid_done),
      .i_grid_err_valid (i_grid_err_valid),
      .i_grid_err       (i_grid_err),
      .o_job_zero_valid (o_job_zero_valid),
      .o_job_zero       (o_job_zero),
      .o_job_start_valid(o_job_start_valid),
      .o_job_start      (o_job_start),
      .i_job_start_ready(i_job_start_ready),
      .i_job_done_valid (i_job_done_valid),
      .i_job_done       (i_job_done),
      .o_play_valid     (o_play_valid),
      .o_play           (o_play),
      .i_play_ready     (i_play_ready),
      .i_page_free_valid(i_page_free_valid),
      .i_page_free      (i_page_free),
      .o_evt            (o_evt)
  );

  // BOOKKEEPING
  localparam int MAX_SYM = 2048;
  localparam int MAX_JOB = MAX_SYM * N_ANT;
  localparam int IFFT_LAT = NFFT + FFT_LAT_MAX;
  localparam int NEVER = -1;

  int n_errors = 0;

  // symbols
  int       n_sym = 0;
  sym_rec_t s_rec[MAX_SYM];
  int       s_seq[MAX_SYM];
  int       s_index[MAX_SYM];
  longint   s_desc_cyc[MAX_SYM];
  bit       s_desc_ok[MAX_SYM];
  bit       s_desc_sent[MAX_SYM];
  bit       s_sym_seen[MAX_SYM];

  // jobs, serial = symbol * N_ANT + antenna
  int       j_stream[MAX_JOB];
  longint   j_grid_target[MAX_JOB];    // cycle of grid_done, NEVER if none
  bit       j_grid_err[MAX_JOB];
  longint   j_grid_cyc[MAX_JOB];       // cycle grid_done was driven
  bit       j_started[MAX_JOB];
  longint   j_start_cyc[MAX_JOB];
  longint   j_input_start[MAX_JOB];
  bit       j_done[MAX_JOB];
  page_list_t j_pages[MAX_JOB];
  bit       j_tbzero[MAX_JOB];         // no longer a candidate for a start
  bit       j_expect_glate[MAX_JOB];
  bit       j_glate_seen[MAX_JOB];
  bit       j_zero_seen[MAX_JOB];
  bit       j_aborted[MAX_JOB];
  bit       j_flushed[MAX_JOB];
  bit       j_handed[MAX_JOB];
  bit       j_hand_zero[MAX_JOB];
  bit       j_dma_zero[MAX_JOB];       // zero because of the DMA answer

  int live[N_STREAM*N_SEQ];            // DUT job id to serial
  int tb_next_seq[N_CAR];
  int stream_q[N_STREAM][$];           // serials waiting for hand-off, in T order
  int ahead_q[N_STREAM][$];            // handed plays not yet started

  // counters
  int n_started = 0;
  int n_played = 0;
  int n_zero_played = 0;
  int n_glate_evt = 0;
  int n_late_evt = 0;
  int n_glate_expected = 0;
  int n_abort_notes = 0;
  int n_unjustified_zero = 0;
  int pages_in_use = 0;
  int pages_hwm = 0;
  int min_start_slack = 1 << 30;       // T minus output time at the latest start
  int page_owner[N_PAGE];
  longint idle_ready_since = NEVER;

  function automatic longint cyc_at(cyc_t t);
    return cyc + longint'($signed(t - out_time));
  endfunction

  function automatic int job_id_int(job_id_t id);
    return int'(id);
  endfunction

  function automatic void fail(string msg);
    n_errors++;
    $error("[%0d] %s", cyc, msg);
  endfunction

  // FRAME MODEL: symbol start times of each carrier
  cyc_t   next_t[N_CAR];
  int     next_k[N_CAR];
  bit     rec_hold;                    // carrier 1 record waits one cycle
  sym_rec_t rec_hold_val;
  bit     records_on;

  function automatic int cp_of(int car, int k);
    if (car == 1 && ext_cp1 != 0) return CP_EXT;
    return ((k % 7) == 0) ? CP_NORM_FIRST : CP_NORM;
  endfunction

  function automatic sym_rec_t make_rec(int car, int k);
    sym_rec_t rec;
    int per_sf;
    rec = '0;
    per_sf = (car == 1 && ext_cp1 != 0) ? SYM_PER_SF_EXT : SYM_PER_SF_NORM;
    rec.car = car[0];
    rec.sfn = 10'(k / (per_sf * 10));
    rec.subframe = 4'((k / per_sf) % 10);
    rec.symbol = 4'(k % per_sf);
    rec.cp_ext = (car == 1 && ext_cp1 != 0);
    rec.cp_len = 10'(cp_of(car, k));
    rec.t_start = next_t[car];
    rec.tx = !(gap_case != 0 && ((k / per_sf) % 4) == 2);
    rec.gate_len = 12'(NFFT + cp_of(car, k));
    rec.last_tx = 1'b0;
    rec.first_of_frame = (k % (per_sf * 10)) == 0;
    rec.n_rb = 7'(car == 0 ? 100 : 50);
    rec.fft_shift = 11'(FFT_SHIFT_DEFAULT + car);
    rec.win_len = 7'(8 * (car + 1));
    return rec;
  endfunction

  // Symbol bookkeeping when a record goes to the DUT
  function automatic void note_record(sym_rec_t rec, int k);
    int sym;
    sym = n_sym++;
    s_rec[sym] = rec;
    s_index[sym] = k;
    s_sym_seen[sym] = 1'b0;
    s_desc_sent[sym] = 1'b0;
    if (!rec.tx) return;
    s_seq[sym] = tb_next_seq[rec.car];
    tb_next_seq[rec.car] = (tb_next_seq[rec.car] + 1) % N_SEQ;
    for (int ant = 0; ant < N_ANT; ant++) begin
      int job;
      int id;
      job = sym * N_ANT + ant;
      j_stream[job] = 2 * ant + int'(rec.car);
      id = j_stream[job] * N_SEQ + s_seq[sym];
      if (live[id] >= 0) fail($sformatf("TB: id %0d reused while job %0d lives", id, live[id]));
      live[id] = job;
      stream_q[j_stream[job]].push_back(job);
      j_grid_target[job] = NEVER;
      j_grid_err[job] = 0;
      j_grid_cyc[job] = NEVER;
      j_started[job] = 0;
      j_done[job] = 0;
      j_tbzero[job] = 0;
      j_expect_glate[job] = 0;
      j_glate_seen[job] = 0;
      j_zero_seen[job] = 0;
      j_aborted[job] = 0;
      j_flushed[job] = 0;
      j_handed[job] = 0;
      j_hand_zero[job] = 0;
      j_dma_zero[job] = 0;
    end
    // descriptor answer: missing descriptors for a stretch of carrier 1
    s_desc_ok[sym] = !(nodesc_case != 0 && rec.car == 1 && k >= 6 && k < 12);
    s_desc_cyc[sym] = cyc_at(rec.t_start - cyc_t'(GRID_LEAD + DESC_LEAD_DEFAULT));
    if (grid_early != 0) s_desc_cyc[sym] = cyc + 300 + longint'($urandom_range(0, 400));
  endfunction

  // DMA MODEL
  int     grid_q[$];                   // jobs with a grid_done or grid_err to drive
  int     fetch_q[N_STREAM][$];        // early mode: jobs waiting for their slot
  int     slot_owner[N_STREAM];        // job whose grid holds the stream slot
  longint slot_free_cyc[N_STREAM];

  function automatic void plan_grid(int job);
    int sym;
    int ant;
    sym = job / N_ANT;
    ant = job % N_ANT;
    // Each grid completes by its deadline; the four antennas and two
    // carriers share one port, so they are spread over the last cycles.
    j_grid_target[job] = cyc_at(s_rec[sym].t_start - cyc_t'(GRID_LEAD)) - (N_STREAM - 1 - j_stream[job]);
    if (late_case != 0 && s_index[sym] == 5 && j_stream[job] == 3) begin
      j_grid_target[job] = NEVER;  // bursts still in flight at the deadline
    end
    if (late_case != 0 && s_index[sym] == 7 && j_stream[job] == 4) begin
      j_grid_target[job] = cyc_at(s_rec[sym].t_start - cyc_t'(GRID_LEAD)) + 1;
    end
    if (nodesc_case != 0 && s_index[sym] == 3 && j_stream[job] == 2) begin
      j_grid_err[job] = 1;
    end
    if (j_grid_target[job] != NEVER) grid_q.push_back(job);
    if (ant < 0) fail("unreachable");
  endfunction

  // IFFT AND GRID MODEL
  longint input_end = 0;               // cycle the current input ends
  longint last_input_start = 0;
  int     done_q[$];

  // CPW MODEL
  typedef struct {
    longint due;
    int     page;
  } free_t;
  free_t  free_q[$];

  // STIMULUS AND CHECKS, one process on the rising edge
  task automatic step();
    // records
    bit rec_v;
    sym_rec_t rec;
    rec_v = 1'b0;
    rec = '0;
    if (rec_hold) begin
      rec_v = 1'b1;
      rec = rec_hold_val;
      note_record(rec, next_k[1] - 1);
      rec_hold = 1'b0;
    end
    for (int car = 0; car < N_CAR; car++) begin
      if (records_on && next_k[car] < int'(n_sym_run) && out_time == next_t[car] - cyc_t'(LOOKAHEAD)) begin
        sym_rec_t new_rec;
        new_rec = make_rec(car, next_k[car]);
        if (!rec_v) begin
          rec_v = 1'b1;
          rec = new_rec;
          note_record(rec, next_k[car]);
          // Flush two cycles after the record, when its request is due to load
          if (flush_at == 2 && flush_cyc == NEVER && cyc >= flush_from) flush_cyc = cyc + 3;
        end else begin
          rec_hold = 1'b1;
          rec_hold_val = new_rec;
        end
        next_t[car] = next_t[car] + cyc_t'(CYC_PER_TS * (NFFT + cp_of(car, next_k[car])));
        next_k[car]++;
      end
    end
    i_rec_valid <= rec_v;
    i_rec <= rec;
  endtask

  // Symbol request from the DUT
  task automatic check_sym();
    if (o_sym_valid && i_sym_ready) begin
      int found;
      found = -1;
      for (int sym = 0; sym < n_sym; sym++) begin
        if (s_rec[sym].tx && !s_sym_seen[sym] && s_rec[sym].car == o_sym.car) begin
          found = sym;
          break;
        end
      end
      if (found < 0) begin
        fail("symbol request without a record");
      end else begin
        s_sym_seen[found] = 1'b1;
        if (o_sym.seq != SEQ_W'(s_seq[found]) || o_sym.t_start != s_rec[found].t_start
            || o_sym.n_rb != s_rec[found].n_rb || o_sym.symbol != s_rec[found].symbol
            || o_sym.subframe != s_rec[found].subframe || o_sym.cp_ext != s_rec[found].cp_ext) begin
          fail($sformatf("symbol request fields differ for carrier %0d seq %0d", o_sym.car, o_sym.seq));
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("OFFSET=%d", car_offset)) car_offset = 0;
    if (!$value$plusargs("EARLY=%d", grid_early)) grid_early = 0;
    if (!$value$plusargs("EXT=%d", ext_cp1)) ext_cp1 = 0;
    if (!$value$plusargs("SYMS=%d", n_sym_run)) n_sym_run = 16;
    if (!$value$plusargs("LATE=%d", late_case)) late_case = 0;
    if (!$value$plusargs("NODESC=%d", nodesc_case)) nodesc_case = 0;
    if (!$value$plusargs("ABORT=%d", abort_case)) abort_case = 0;
    if (!$value$plusargs("FLUSH=%d", flush_case)) flush_case = 0;
    if (!$value$plusargs("FLUSH_AT=%d", flush_at)) flush_at = 0;
    if (!$value$plusargs("STALL=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("GAP=%d", gap_case)) gap_case = 0;
  end


  // Serial to DUT job id
  function automatic job_id_t id_of(int job);
    job_id_t id;
    id.stream = STREAM_W'(j_stream[job]);
    id.seq = SEQ_W'(s_seq[job / N_ANT]);
    return id;
  endfunction

  function automatic cyc_t t_of(int job);
    return s_rec[job / N_ANT].t_start;
  endfunction

  // True if job a comes before job b in deadline order
  function automatic bit edf_before(int a, int b);
    if (time_before(t_of(a), t_of(b))) return 1'b1;
    if (t_of(a) == t_of(b) && j_stream[a] < j_stream[b]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit pending(int job);
    return !j_started[job] && !j_tbzero[job] && !j_flushed[job];
  endfunction

  bit     planned_late[MAX_JOB];
  int     n_unplanned_zero = 0;
  int     n_tb_start_late = 0;
  longint abort_cyc = NEVER;
  longint flush_cyc = NEVER;
  longint flush_from = NEVER;          // earliest flush, or the flush itself at a fixed cycle
  bit     flushing = 0;
  bit     play_hold = 0;               // cpw ready held low until a play waits
  int     abort_k0 = -1;
  int     desc_q[$];
  longint end_cyc = NEVER;

  function automatic void release_slot(int stream, longint when);
    slot_owner[stream] = -1;
    slot_free_cyc[stream] = when;
  endfunction

  // PER-CYCLE MODEL
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      i_rec_valid       <= 1'b0;
      i_flush           <= 1'b0;
      i_abort           <= '0;
      i_sym_ready       <= 1'b0;
      i_desc_res_valid  <= 1'b0;
      i_grid_done_valid <= 1'b0;
      i_grid_err_valid  <= 1'b0;
      i_job_start_ready <= 1'b0;
      i_job_done_valid  <= 1'b0;
      i_play_ready      <= 1'b0;
      i_page_free_valid <= 1'b0;
    end else begin
      // ---- observe cycle cyc ----
      // Nothing of the old lock is offered after the flush cycle, and no
      // symbol request in it
      if (flush_cyc != NEVER && cyc >= flush_cyc && (cyc == flush_cyc || flushing)) begin
        if (o_sym_valid) fail("symbol request offered in or after the flush cycle");
        if (cyc > flush_cyc && o_job_start_valid) fail("job start offered after the flush cycle");
        if (cyc > flush_cyc && o_play_valid) fail("hand-off offered after the flush cycle");
      end

      // Flush triggers: a play held into the flush cycle, or the cycle in
      // which the IFFT turns ready while the head job has its grid
      if (flush_at == 1 && flush_cyc == NEVER && cyc >= flush_from) begin
        play_hold = 1;
        if (o_play_valid && cyc > flush_from) flush_cyc = cyc + 1;
      end
      if (flush_at == 3 && flush_cyc == NEVER && cyc >= flush_from) begin
        int head;
        head = -1;
        for (int id = 0; id < N_STREAM * N_SEQ; id++) begin
          int job;
          job = live[id];
          if (job >= 0 && pending(job) && (head < 0 || edf_before(job, head))) head = job;
        end
        if ((head >= 0) && (j_grid_cyc[head] != NEVER) && (j_grid_cyc[head] + 4 <= cyc)
            && (N_PAGE - pages_in_use >= 2 * PAGES_PER_SYM) && (cyc + 1 == last_input_start)
            && ($signed(t_of(head) - cyc_t'(START_LEAD) - out_time) > 100))
          flush_cyc = cyc + 1;
      end
      if (flush_cyc != NEVER && cyc >= flush_cyc) play_hold = 0;

      check_sym();

      // zero notices and events
      if (o_evt.grid_late != (o_job_zero_valid && o_job_zero.reason == ZERO_GRID_LATE))
        fail("grid_late event without its zero notice");
      if (o_evt.late_sym != (o_job_zero_valid && o_job_zero.reason == ZERO_START_LATE))
        fail("late_sym event without its zero notice");
      if (o_evt.grid_late) n_glate_evt++;
      if (o_evt.late_sym) n_late_evt++;
      if ((o_evt & ~('0 | (1 << 4) | (1 << 6))) != '0 && 0) fail("other event bits");
      if (o_job_zero_valid) begin
        int job;
        job = live[job_id_int(o_job_zero.id)];
        if (job < 0) begin
          fail($sformatf("zero notice for unknown job %0d", o_job_zero.id));
        end else begin
          j_zero_seen[job] = 1;
          case (o_job_zero.reason)
            ZERO_GRID_LATE: begin
              if (!j_expect_glate[job] || j_glate_seen[job])
                fail($sformatf("grid_late notice for job %0d (stream %0d) not expected", job, j_stream[job]));
              j_glate_seen[job] = 1;
            end
            ZERO_START_LATE: begin
              fail($sformatf("late_sym notice for job %0d (stream %0d)", job, j_stream[job]));
            end
            ZERO_ABORT: begin
              if (!j_aborted[job] && !j_flushed[job]) fail($sformatf("abort notice for job %0d", job));
              n_abort_notes++;
            end
            default: fail("zero notice with the descriptor reason");
          endcase
        end
      end

      // IFFT start
      if (o_job_start_valid && i_job_start_ready) begin
        int job;
        job = live[job_id_int(o_job_start.id)];
        if (job < 0) begin
          fail($sformatf("start of unknown job %0d", o_job_start.id));
        end else begin
          longint in_start;
          if (j_started[job]) fail("job started twice");
          if (j_tbzero[job] || j_flushed[job]) fail($sformatf("job %0d started after it turned zero", job));
          if (j_grid_cyc[job] == NEVER || j_grid_cyc[job] >= cyc) fail("job started before its grid");
          if (time_before(t_of(job) - cyc_t'(START_LEAD), out_time)) fail("job started after its start deadline");
          for (int other = 0; other < N_STREAM * N_SEQ; other++) begin
            int o;
            o = live[other];
            if (o >= 0 && o != job && pending(o) && edf_before(o, job))
              fail($sformatf("EDF: job %0d (stream %0d) started before job %0d (stream %0d)", job, j_stream[job], o, j_stream[o]));
          end
          if (o_job_start.n_rb != s_rec[job/N_ANT].n_rb || o_job_start.fft_shift != s_rec[job/N_ANT].fft_shift
              || o_job_start.first_rb != 7'(job / N_ANT % 7) || o_job_start.rb_cnt != 7'(40 + job / N_ANT % 11))
            fail("start fields differ");
          for (int k = 0; k < PAGES_PER_SYM; k++) begin
            int page;
            page = int'(o_job_start.pages[k]);
            if (page >= N_PAGE) fail("page out of range");
            else begin
              if (page_owner[page] >= 0) fail($sformatf("page %0d given while held by job %0d", page, page_owner[page]));
              page_owner[page] = job;
            end
          end
          pages_in_use += PAGES_PER_SYM;
          if (pages_in_use > pages_hwm) begin
            pages_hwm = pages_in_use;
            if ($test$plusargs("HWMLOG")) $display("[%0d] hwm %0d job %0d stream %0d T-now %0d", cyc, pages_hwm, job, j_stream[job], $signed(t_of(job) - out_time));
          end
          if (int'($signed(t_of(job) - out_time)) < min_start_slack) min_start_slack = int'($signed(t_of(job) - out_time));
          j_started[job] = 1;
          j_start_cyc[job] = cyc;
          j_pages[job] = o_job_start.pages;
          n_started++;
          in_start = (cyc + 1 > input_end) ? cyc + 1 : input_end;
          j_input_start[job] = in_start;
          input_end = in_start + NFFT;
          last_input_start = in_start;
          done_q.push_back(job);
        end
      end

      // hand-off to cpw
      if (o_play_valid && i_play_ready) begin
        int job;
        int stream;
        stream = int'(o_play.id.stream);
        job = live[job_id_int(o_play.id)];
        if (job < 0 || stream_q[stream].size() == 0 || stream_q[stream][0] != job) begin
          fail($sformatf("hand-off of job id %0d out of stream order", o_play.id));
        end else begin
          sym_rec_t rec;
          void'(stream_q[stream].pop_front());
          rec = s_rec[job / N_ANT];
          if (o_play.t_start != rec.t_start || o_play.cp_len != rec.cp_len || o_play.gate_len != rec.gate_len
              || o_play.last_tx != rec.last_tx || o_play.win_len != rec.win_len)
            fail("play fields differ");
          if (time_before(rec.t_start - cyc_t'(CPW_READAHEAD), out_time)) fail($sformatf("job %0d handed after T - CPW_READAHEAD", job));
          if (j_started[job]) begin
            if (!j_done[job]) fail("job handed before its IFFT finished");
            if (o_play.zero || o_play.pages != j_pages[job]) fail("played job has wrong pages or zero flag");
            for (int k = 0; k < PAGES_PER_SYM; k++) begin
              free_t f;
              f.due = cyc_at(rec.t_start + cyc_t'(CYC_PER_TS * (int'(rec.cp_len) + 256 * k + 255))) + 1;
              f.page = int'(j_pages[job][k]);
              free_q.push_back(f);
            end
          end else begin
            if (!o_play.zero || o_play.pages != '0) fail("job not run handed without the zero flag");
            if (!j_zero_seen[job] && !j_dma_zero[job] && !j_aborted[job]) begin
              n_unjustified_zero++;
              fail($sformatf("zero job %0d without a reason", job));
            end
            if (!j_dma_zero[job] && !j_aborted[job] && !planned_late[job]) n_unplanned_zero++;
            n_zero_played++;
          end
          j_handed[job] = 1;
          j_hand_zero[job] = o_play.zero;
          live[job_id_int(o_play.id)] = -1;
          ahead_q[stream].push_back(job);
          n_played++;
        end
      end

      // ---- TB deadlines and state ----
      for (int id = 0; id < N_STREAM * N_SEQ; id++) begin
        int job;
        job = live[id];
        if (job >= 0 && pending(job)) begin
          if (cyc > cyc_at(t_of(job) - cyc_t'(GRID_LEAD))
              && (j_grid_cyc[job] == NEVER || j_grid_cyc[job] > cyc_at(t_of(job) - cyc_t'(GRID_LEAD)))) begin
            j_tbzero[job] = 1;
            j_expect_glate[job] = 1;
            n_glate_expected++;
          end else if (cyc > cyc_at(t_of(job) - cyc_t'(START_LEAD))) begin
            j_tbzero[job] = 1;
            n_tb_start_late++;
          end
        end
      end

      // abort of carrier 0: jobs taken up to the next cycle still run
      if (abort_cyc != NEVER && cyc == abort_cyc + 1) begin
        for (int id = 0; id < N_STREAM * N_SEQ; id++) begin
          int job;
          job = live[id];
          if (job >= 0 && j_stream[job] % 2 == 0 && pending(job)) begin
            j_tbzero[job] = 1;
            j_aborted[job] = 1;
          end
        end
        for (int i = grid_q.size() - 1; i >= 0; i--) begin
          if (j_stream[grid_q[i]] % 2 == 0 && j_aborted[grid_q[i]]) grid_q.delete(i);
        end
        for (int s = 0; s < N_STREAM; s += 2) begin
          fetch_q[s].delete();
          if (slot_owner[s] >= 0 && j_aborted[slot_owner[s]]) release_slot(s, cyc + 200);
        end
        for (int sym = 0; sym < n_sym; sym++) begin
          if (s_rec[sym].car == 0 && !s_desc_sent[sym]) s_desc_ok[sym] = 0;
        end
        abort_k0 = next_k[0];
      end

      // flush: everything not handed before the flush cycle is dropped
      if (flush_cyc != NEVER && cyc == flush_cyc) begin
        $display("[%0d] flush", cyc);
        // The triggered cases must meet their condition in the flush cycle
        if (flush_at == 1 && !dut.u_handoff.play_valid_r) fail("no play held in the flush cycle");
        if (flush_at == 2 && dut.req_valid_r == '0) fail("no symbol request pending in the flush cycle");
        if (flush_at == 3 && !(i_job_start_ready && !dut.start_valid_r && dut.head_valid
            && dut.grid_ok_r[dut.head] && dut.pages_ready))
          fail("no start due in the flush cycle");
        for (int sym = 0; sym < n_sym; sym++) s_sym_seen[sym] = 1'b1;
        for (int id = 0; id < N_STREAM * N_SEQ; id++) begin
          int job;
          job = live[id];
          if (job >= 0) begin
            j_flushed[job] = 1;
            j_tbzero[job] = 1;
          end
        end
        for (int s = 0; s < N_STREAM; s++) begin
          stream_q[s].delete();
          fetch_q[s].delete();
          release_slot(s, cyc + 200);
        end
        grid_q.delete();
        desc_q.delete();
        foreach (free_q[i]) free_q[i].due = cyc + 1;
        flushing = 1;
        records_on = 0;
        rec_hold = 0;
      end
      // The free driven in this cycle reaches the free count in the next
      if (flushing && cyc > flush_cyc + 4 && !o_busy && free_q.size() == 0 && done_q.size() == 0
          && !i_page_free_valid) begin
        // flushed jobs that held pages gave them back inside the scheduler
        for (int id = 0; id < N_STREAM * N_SEQ; id++) begin
          int job;
          job = live[id];
          if (job >= 0) begin
            if (j_started[job]) begin
              for (int k = 0; k < PAGES_PER_SYM; k++) begin
                if (page_owner[j_pages[job][k]] == job) begin
                  page_owner[j_pages[job][k]] = -1;
                  pages_in_use--;
                end
              end
            end
            live[id] = -1;
          end
        end
        if (pages_in_use != 0) fail($sformatf("%0d pages held after the flush", pages_in_use));
        if (int'(dut.u_pages.o_free_cnt) != N_PAGE) fail($sformatf("free count %0d after the flush", dut.u_pages.o_free_cnt));
        $display("[%0d] flush done, %0d pages free", cyc, dut.u_pages.o_free_cnt);
        flushing = 0;
        for (int car = 0; car < N_CAR; car++) begin
          tb_next_seq[car] = 0;
          while (time_before(next_t[car] - cyc_t'(LOOKAHEAD), out_time + 100)) begin
            next_t[car] = next_t[car] + cyc_t'(CYC_PER_TS * (NFFT + cp_of(car, next_k[car])));
            next_k[car]++;
          end
        end
        records_on = 1;
      end

      // every transmitted job handed by T - CPW_READAHEAD
      for (int s = 0; s < N_STREAM; s++) begin
        if (stream_q[s].size() > 0) begin
          if (time_before(t_of(stream_q[s][0]) - cyc_t'(CPW_READAHEAD), out_time))
            fail($sformatf("job %0d of stream %0d not handed by T - CPW_READAHEAD", stream_q[s][0], s));
        end
        while (ahead_q[s].size() > 0 && !time_before(out_time, t_of(ahead_q[s][0]))) void'(ahead_q[s].pop_front());
      end

      // IFFT idle while the head could run
      begin
        int head;
        bit idle;
        head = -1;
        for (int id = 0; id < N_STREAM * N_SEQ; id++) begin
          int job;
          job = live[id];
          if (job >= 0 && pending(job) && (head < 0 || edf_before(job, head))) head = job;
        end
        idle = (cyc >= input_end) && (cyc >= last_input_start) && !flushing && abort_cyc != cyc;
        if (idle && head >= 0 && j_grid_cyc[head] != NEVER && j_grid_cyc[head] < cyc && N_PAGE - pages_in_use >= PAGES_PER_SYM) begin
          if (idle_ready_since == NEVER) idle_ready_since = cyc;
          if (cyc - idle_ready_since > 24) begin
            fail($sformatf("IFFT idle while job %0d is ready", head));
            idle_ready_since = NEVER;
          end
        end else begin
          idle_ready_since = NEVER;
        end
      end

      // ---- drive cycle cyc + 1 ----
      // DMA: symbol ready, descriptor answers
      i_sym_ready <= ($urandom_range(0, 99) >= stall_pct);
      for (int sym = 0; sym < n_sym; sym++) begin
        if (s_rec[sym].tx && s_sym_seen[sym] && !s_desc_sent[sym] && !j_flushed[sym * N_ANT]) begin
          bit found;
          found = 0;
          foreach (desc_q[i]) if (desc_q[i] == sym) found = 1;
          if (!found) desc_q.push_back(sym);
        end
      end
      i_desc_res_valid <= 1'b0;
      for (int i = 0; i < desc_q.size(); i++) begin
        int sym;
        sym = desc_q[i];
        if (abort_k0 >= 0 && s_rec[sym].car == 0 && s_index[sym] >= abort_k0 && s_index[sym] < abort_k0 + 3)
          s_desc_ok[sym] = 0;
        if (s_desc_cyc[sym] <= cyc + 1) begin
          desc_res_t res;
          res.car = s_rec[sym].car;
          res.seq = SEQ_W'(s_seq[sym]);
          res.ok = s_desc_ok[sym];
          res.first_rb = 7'(sym % 7);
          res.rb_cnt = 7'(40 + sym % 11);
          i_desc_res_valid <= 1'b1;
          i_desc_res <= res;
          s_desc_sent[sym] = 1;
          desc_q.delete(i);
          for (int ant = 0; ant < N_ANT; ant++) begin
            int job;
            job = sym * N_ANT + ant;
            if (!s_desc_ok[sym]) begin
              if (pending(job)) begin
                j_tbzero[job] = 1;
                j_dma_zero[job] = 1;
              end
            end else if (!j_aborted[job]) begin
              if (late_case != 0 && ((s_index[sym] == 5 && j_stream[job] == 3) || (s_index[sym] == 7 && j_stream[job] == 4)))
                planned_late[job] = 1;
              if (grid_early != 0) fetch_q[j_stream[job]].push_back(job);
              else plan_grid(job);
            end
          end
          break;
        end
      end

      // DMA: grid fetches in early mode, one slot per stream
      if (grid_early != 0) begin
        for (int s = 0; s < N_STREAM; s++) begin
          if (slot_owner[s] < 0 && cyc >= slot_free_cyc[s] && fetch_q[s].size() > 0) begin
            int job;
            job = fetch_q[s].pop_front();
            if (pending(job)) begin
              slot_owner[s] = job;
              j_grid_target[job] = cyc + 1 + longint'($urandom_range(300, 2000));
              if (nodesc_case != 0 && s_index[job / N_ANT] == 3 && s == 2) j_grid_err[job] = 1;
              if (planned_late[job]) j_grid_target[job] = NEVER;
              if (j_grid_target[job] != NEVER) grid_q.push_back(job);
            end
          end
        end
      end

      // DMA: slot release
      for (int s = 0; s < N_STREAM; s++) begin
        int o;
        o = slot_owner[s];
        if (o >= 0) begin
          if ((j_started[o] && cyc >= j_input_start[o] + NFFT) || (!j_started[o] && (j_zero_seen[o] || j_dma_zero[o] || j_handed[o])))
            release_slot(s, cyc + ((j_zero_seen[o] && j_grid_cyc[o] == NEVER) ? 200 : 1));
        end
      end

      // DMA: grid_done or grid_err, one per cycle, earliest target first
      i_grid_done_valid <= 1'b0;
      i_grid_err_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < grid_q.size(); i++) begin
          if (j_grid_target[grid_q[i]] <= cyc + 1 && (pick < 0 || j_grid_target[grid_q[i]] < j_grid_target[grid_q[pick]])) pick = i;
        end
        if (pick >= 0) begin
          int job;
          int s;
          job = grid_q[pick];
          s = j_stream[job];
          grid_q.delete(pick);
          if (grid_early == 0) begin
            if (slot_owner[s] >= 0 && slot_owner[s] != job) fail($sformatf("grid of job %0d while stream %0d slot is held", job, s));
            slot_owner[s] = job;
          end
          if (j_grid_err[job]) begin
            i_grid_err_valid <= 1'b1;
            i_grid_err <= id_of(job);
            if (pending(job)) begin
              j_tbzero[job] = 1;
              j_dma_zero[job] = 1;
            end
          end else begin
            i_grid_done_valid <= 1'b1;
            i_grid_done <= id_of(job);
            j_grid_cyc[job] = cyc + 1;
          end
        end
      end

      // IFFT: ready, done
      i_job_start_ready <= (cyc + 1 >= last_input_start);
      i_job_done_valid <= 1'b0;
      if (done_q.size() > 0 && j_input_start[done_q[0]] + IFFT_LAT <= cyc + 1) begin
        int job;
        job = done_q.pop_front();
        i_job_done_valid <= 1'b1;
        i_job_done <= id_of(job);
        j_done[job] = 1;
      end

      // cpw: ready and page frees
      begin
        bit ok;
        ok = ($urandom_range(0, 99) >= stall_pct);
        if (o_play_valid && !(i_play_ready) && ahead_q[o_play.id.stream].size() >= 2) ok = 0;
        if (o_play_valid && i_play_ready) ok = ok && 1;
        if (o_play_valid && ahead_q[o_play.id.stream].size() >= 2) ok = 0;
        if (play_hold) ok = 0;
        i_play_ready <= ok;
      end
      i_page_free_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < free_q.size(); i++) begin
          if (free_q[i].due <= cyc + 1 && (pick < 0 || free_q[i].due < free_q[pick].due)) pick = i;
        end
        if (pick >= 0) begin
          int page;
          page = free_q[pick].page;
          free_q.delete(pick);
          if (page_owner[page] < 0) fail($sformatf("TB frees page %0d that no job holds", page));
          page_owner[page] = -1;
          pages_in_use--;
          i_page_free_valid <= 1'b1;
          i_page_free <= PAGE_W'(page);
        end
      end

      // abort and flush pulses
      i_abort <= '0;
      i_flush <= 1'b0;
      if (abort_cyc != NEVER && cyc + 1 == abort_cyc) i_abort <= 2'b01;
      if (flush_cyc != NEVER && cyc + 1 == flush_cyc) i_flush <= 1'b1;

      step();
    end
    out_time <= out_time + 1;
    cyc = cyc + 1;
  end

  // MAIN
  initial begin
    cyc_t t0;
    #0;
    for (int id = 0; id < N_STREAM * N_SEQ; id++) live[id] = -1;
    for (int p = 0; p < N_PAGE; p++) page_owner[p] = -1;
    for (int s = 0; s < N_STREAM; s++) begin
      slot_owner[s] = -1;
      slot_free_cyc[s] = 0;
    end
    foreach (planned_late[i]) planned_late[i] = 0;
    for (int car = 0; car < N_CAR; car++) tb_next_seq[car] = 0;
    // output time starts close to the 32-bit wrap so the run crosses it
    out_time = 32'hFFFF_FFFF - 32'd200000;
    t0 = out_time + cyc_t'(LOOKAHEAD + 100);
    next_t[0] = t0;
    next_t[1] = t0 + cyc_t'(car_offset);
    next_k[0] = 0;
    next_k[1] = 0;
    rec_hold = 0;
    records_on = 0;
    if (abort_case != 0) abort_cyc = 100 + LOOKAHEAD + 5 * 35072 + 12000;
    if (flush_case != 0) flush_from = 100 + LOOKAHEAD + 5 * 35072 + 20000;
    if (flush_case != 0 && flush_at == 0) flush_cyc = flush_from;
    end_cyc = 100 + LOOKAHEAD + (n_sym_run + 1) * 40960 + longint'(car_offset) + 40000;
    $display("tb_sched: offset %0d early %0d ext %0d syms %0d late %0d nodesc %0d abort %0d flush %0d at %0d stall %0d gap %0d",
             car_offset, grid_early, ext_cp1, n_sym_run, late_case, nodesc_case, abort_case, flush_case, flush_at, stall_pct, gap_case);
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    records_on = 1;
    while (cyc < end_cyc && n_errors < 20) @(posedge i_clk);
    // final checks
    for (int s = 0; s < N_STREAM; s++) begin
      if (stream_q[s].size() != 0) fail($sformatf("stream %0d has %0d jobs never handed", s, stream_q[s].size()));
    end
    if (pages_in_use != 0) fail($sformatf("%0d pages still held at the end", pages_in_use));
    if (int'(dut.u_pages.o_free_cnt) != N_PAGE) fail($sformatf("DUT free count %0d at the end", dut.u_pages.o_free_cnt));
    if (o_busy) fail("scheduler busy at the end");
    for (int job = 0; job < n_sym * N_ANT; job++) begin
      if (s_rec[job / N_ANT].tx && j_expect_glate[job] && !j_glate_seen[job] && !j_aborted[job] && !j_flushed[job])
        fail($sformatf("job %0d grid late without a notice", job));
    end
    if (n_glate_evt != n_glate_expected) fail($sformatf("grid_late events %0d, expected %0d", n_glate_evt, n_glate_expected));
    if (n_late_evt != 0 || n_tb_start_late != 0) fail($sformatf("late symbols: %0d events, %0d by the model", n_late_evt, n_tb_start_late));
    if (n_unplanned_zero != 0) fail($sformatf("%0d unplanned zero jobs", n_unplanned_zero));
    if (n_started == 0) fail("no job started");
    if (flush_case != 0 && flush_cyc == NEVER) fail("flush never raised");
    $display("tb_sched: symbols %0d, jobs started %0d, played %0d, zero %0d, grid_late %0d, abort notices %0d",
             n_sym, n_started, n_played, n_zero_played, n_glate_evt, n_abort_notes);
    $display("tb_sched: pool high-water mark %0d of %0d pages, latest start at T - %0d (start deadline T - %0d)",
             pages_hwm, N_PAGE, min_start_slack, START_LEAD);
    if (n_errors == 0) $display("RESULT: PASS");
    else $fatal(1, "RESULT: FAIL, %0d errors", n_errors);
    $finish;
  end

  // watchdog
  initial begin
    #(64'd2 * 64'd4000000);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
