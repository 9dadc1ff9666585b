// IFFT job scheduler: job table, deadline checks, earliest-deadline starts and page allocation.
module tba_sched
  import tba_pkg::*;
#(
    parameter int unsigned GRID_LEAD_CYC  = GRID_LEAD,
    parameter int unsigned START_LEAD_CYC = START_LEAD,
    parameter int unsigned POOL_PAGES     = N_PAGE,
    parameter int unsigned TIME_W         = $bits(cyc_t)  // deadline and order compare width
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cyc_t                   i_out_time,
    // symbol records
    input  logic                   i_rec_valid,
    input  sym_rec_t               i_rec,
    // flush and ring abort
    input  logic                   i_flush,
    input  logic      [ N_CAR-1:0] i_abort,
    output logic                   o_busy,
    // tba_dma
    output logic                   o_sym_valid,
    output dma_sym_t               o_sym,
    input  logic                   i_sym_ready,
    input  logic                   i_desc_res_valid,
    input  desc_res_t              i_desc_res,
    input  logic                   i_grid_done_valid,
    input  job_id_t                i_grid_done,
    input  logic                   i_grid_err_valid,
    input  job_id_t                i_grid_err,
    output logic                   o_job_zero_valid,
    output job_zero_t              o_job_zero,
    // tba_grid and tba_fft
    output logic                   o_job_start_valid,
    output ifft_job_t              o_job_start,
    input  logic                   i_job_start_ready,
    input  logic                   i_job_done_valid,
    input  job_id_t                i_job_done,
    // tba_cpw
    output logic                   o_play_valid,
    output play_t                  o_play,
    input  logic                   i_play_ready,
    input  logic                   i_page_free_valid,
    input  logic      [PAGE_W-1:0] i_page_free,
    output evt_t                   o_evt
);

  localparam int unsigned N_JOB = N_STREAM * N_SEQ;
  localparam int unsigned JOB_W = STREAM_W + SEQ_W;
  localparam int unsigned N_SYM = N_CAR * N_SEQ;
  localparam int unsigned SYM_W = $clog2(N_SYM);

  // Deadlines and the start order use the low TIME_W bits of the output
  // time. The product compares all of them, a formal harness fewer.
  typedef logic [TIME_W-1:0] tm_t;

  function automatic logic tm_before(tm_t a, tm_t b);
    return $signed(a - b) < 0;
  endfunction

  // The issue limit sits two cycles before the start deadline so that a job
  // chosen on the last allowed cycle is still taken by T - START_LEAD.
  localparam tm_t START_LIMIT = tm_t'(START_LEAD_CYC + 2);

  typedef enum logic [2:0] {
    JOB_FREE,
    JOB_WAIT,      // waiting for grid, pages and its turn
    JOB_RUN,       // in the IFFT
    JOB_DONE,      // last output in the pool, waiting for hand-off
    JOB_ZERO,      // zero job, waiting for hand-off
    JOB_DROP_RUN,  // flushed while running, pages come back at done
    JOB_RETURN,    // flushed, pages going back to the free list
    JOB_DROP       // flushed, only the zero notice to tba_dma is left
  } job_state_e;

  function automatic logic [SYM_W-1:0] sym_of(job_id_t id);
    return {id.stream[0], id.seq};
  endfunction

  // INPUT REGISTERS
  tm_t                   now_r;
  logic                  flushing_r;
  logic      [N_CAR-1:0] abort_r;
  logic                  rec_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  sym_rec_t              rec_r;  // first_of_frame is not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  desc_valid_r;
  desc_res_t             desc_r;
  logic                  grid_done_valid_r;
  job_id_t               grid_done_r;
  logic                  grid_err_valid_r;
  job_id_t               grid_err_r;
  logic                  job_done_valid_r;
  job_id_t               job_done_r;
  logic                  busy_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushing_r        <= 1'b0;
      abort_r           <= '0;
      rec_valid_r       <= 1'b0;
      desc_valid_r      <= 1'b0;
      grid_done_valid_r <= 1'b0;
      grid_err_valid_r  <= 1'b0;
      job_done_valid_r  <= 1'b0;
    end else begin
      flushing_r        <= i_flush || (flushing_r && busy_now);
      abort_r           <= i_abort;
      rec_valid_r       <= i_rec_valid && !i_flush && !flushing_r;
      desc_valid_r      <= i_desc_res_valid;
      grid_done_valid_r <= i_grid_done_valid;
      grid_err_valid_r  <= i_grid_err_valid;
      job_done_valid_r  <= i_job_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    now_r       <= tm_t'(i_out_time);
    rec_r       <= i_rec;
    desc_r      <= i_desc_res;
    grid_done_r <= i_grid_done;
    grid_err_r  <= i_grid_err;
    job_done_r  <= i_job_done;
  end

  // JOB TABLE
  job_state_e   [N_JOB-1:0]            state_r;
  logic         [N_JOB-1:0]            grid_ok_r;
  logic         [N_JOB-1:0]            note_r;  // zero notice owed to tba_dma
  zero_reason_e [N_JOB-1:0]            note_reason_r;

  // SYMBOL TABLE
  cyc_t         [N_SYM-1:0]            sym_t_r;
  tm_t          [N_SYM-1:0]            sym_grid_dl_r;
  tm_t          [N_SYM-1:0]            sym_start_dl_r;
  logic         [N_SYM-1:0][      9:0] sym_cp_len_r;
  logic         [N_SYM-1:0][     11:0] sym_gate_len_r;
  logic         [N_SYM-1:0]            sym_last_tx_r;
  logic         [N_SYM-1:0][      6:0] sym_win_len_r;
  logic         [N_SYM-1:0][ RB_W-1:0] sym_n_rb_r;
  logic         [N_SYM-1:0][     10:0] sym_fft_shift_r;
  logic         [N_SYM-1:0][ RB_W-1:0] sym_first_rb_r;
  logic         [N_SYM-1:0][ RB_W-1:0] sym_rb_cnt_r;
  logic         [N_SYM-1:0]            sym_desc_ok_r;
  logic         [N_CAR-1:0][SEQ_W-1:0] next_seq_r;
  logic         [N_SYM-1:0]            sym_live;

  always_comb begin
    sym_live = '0;
    for (int job = 0; job < N_JOB; job++) begin
      if (state_r[job] != JOB_FREE) begin
        sym_live[sym_of(JOB_W'(job))] = 1'b1;
      end
    end
  end

  // RECORD INTAKE
  // The flush acts in its own cycle, as in tba_cpw and tba_dma, so that no
  // transfer of the old lock is offered from the flush cycle on.
  logic [SYM_W-1:0] new_sym;
  logic             create;
  logic             table_full;

  assign new_sym = {rec_r.car, next_seq_r[rec_r.car]};
  assign table_full = sym_live[new_sym];
  assign create = rec_valid_r && rec_r.tx && !table_full && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r <= '0;
    end else if (i_flush) begin
      next_seq_r <= '0;
    end else if (create) begin
      next_seq_r[rec_r.car] <= next_seq_r[rec_r.car] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (create) begin
      sym_t_r[new_sym]         <= rec_r.t_start;
      sym_grid_dl_r[new_sym]   <= tm_t'(rec_r.t_start) - tm_t'(GRID_LEAD_CYC);
      sym_start_dl_r[new_sym]  <= tm_t'(rec_r.t_start) - START_LIMIT;
      sym_cp_len_r[new_sym]    <= rec_r.cp_len;
      sym_gate_len_r[new_sym]  <= rec_r.gate_len;
      sym_last_tx_r[new_sym]   <= rec_r.last_tx;
      sym_win_len_r[new_sym]   <= rec_r.win_len;
      sym_n_rb_r[new_sym]      <= rec_r.n_rb;
      sym_fft_shift_r[new_sym] <= rec_r.fft_shift;
    end
    if (desc_valid_r && desc_r.ok) begin
      sym_first_rb_r[{desc_r.car, desc_r.seq}] <= desc_r.first_rb;
      sym_rb_cnt_r[{desc_r.car, desc_r.seq}]   <= desc_r.rb_cnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_desc_ok_r <= '0;
    end else begin
      if (create) begin
        sym_desc_ok_r[new_sym] <= 1'b0;
      end
      if (desc_valid_r && desc_r.ok) begin
        sym_desc_ok_r[{desc_r.car, desc_r.seq}] <= 1'b1;
      end
    end
  end

  // SYMBOL REQUESTS TO TBA_DMA
  logic     [N_CAR-1:0] req_valid_r;
  dma_sym_t [N_CAR-1:0] req_r;
  logic                 sym_valid_r;
  dma_sym_t             sym_r;
  logic                 sym_taken;
  logic                 sym_load;
  logic                 sym_load_car;

  assign sym_taken = o_sym_valid && i_sym_ready;
  assign sym_load = (|req_valid_r) && (!sym_valid_r || sym_taken) && !i_flush;
  assign sym_load_car = !req_valid_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= '0;
      sym_valid_r <= 1'b0;
    end else if (i_flush) begin
      req_valid_r <= '0;
      sym_valid_r <= 1'b0;
    end else begin
      if (sym_load) begin
        req_valid_r[sym_load_car] <= 1'b0;
        sym_valid_r <= 1'b1;
      end else if (sym_taken) begin
        sym_valid_r <= 1'b0;
      end
      if (create) begin
        req_valid_r[rec_r.car] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (create) begin
      req_r[rec_r.car].car      <= rec_r.car;
      req_r[rec_r.car].seq      <= next_seq_r[rec_r.car];
      req_r[rec_r.car].sfn      <= rec_r.sfn;
      req_r[rec_r.car].subframe <= rec_r.subframe;
      req_r[rec_r.car].symbol   <= rec_r.symbol;
      req_r[rec_r.car].cp_ext   <= rec_r.cp_ext;
      req_r[rec_r.car].n_rb     <= rec_r.n_rb;
      req_r[rec_r.car].t_start  <= rec_r.t_start;
    end
    if (sym_load) begin
      sym_r <= req_r[sym_load_car];
    end
  end

  // A request still held in the flush cycle is withdrawn there, because
  // tba_dma would take it as a symbol of the new lock.
  assign o_sym_valid = sym_valid_r && !i_flush;
  assign o_sym = sym_r;

  // DEADLINES
  // Reached once the registered output time is at or past the deadline, which
  // matches a grid_done input (two registers deep) taken in the same cycle.
  logic [N_SYM-1:0] grid_due_r;
  logic [N_SYM-1:0] start_due_r;
  logic [N_SYM-1:0] due_armed;

  // A deadline written in this cycle is compared from the next one on
  always_comb begin
    for (int sym = 0; sym < N_SYM; sym++) begin
      due_armed[sym] = sym_live[sym] && !(create && (new_sym == SYM_W'(sym)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_due_r  <= '0;
      start_due_r <= '0;
    end else begin
      for (int sym = 0; sym < N_SYM; sym++) begin
        grid_due_r[sym]  <= !tm_before(now_r, sym_grid_dl_r[sym]) && due_armed[sym];
        start_due_r[sym] <= !tm_before(now_r, sym_start_dl_r[sym]) && due_armed[sym];
      end
    end
  end

  // EARLIEST-DEADLINE HEAD
  logic    [N_CAR-1:0][N_SEQ-1:0][N_ANT-1:0] wait_map;
  tm_t     [N_CAR-1:0][N_SEQ-1:0]            t_map;
  logic                                      head_valid;
  job_id_t                                   head;

  always_comb begin
    for (int car = 0; car < N_CAR; car++) begin
      for (int seq = 0; seq < N_SEQ; seq++) begin
        t_map[car][seq] = tm_t'(sym_t_r[car*N_SEQ+seq]);
        for (int ant = 0; ant < N_ANT; ant++) begin
          wait_map[car][seq][ant] = (state_r[(ant*N_CAR+car)*N_SEQ+seq] == JOB_WAIT);
        end
      end
    end
  end

  tba_sched_edf #(
      .TIME_W(TIME_W)
  ) u_edf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wait      (wait_map),
      .i_next_seq  (next_seq_r),
      .i_t_start   (t_map),
      .o_head_valid(head_valid),
      .o_head      (head)
  );

  // PAGE ALLOCATOR
  logic                    pages_ready;
  page_list_t              pages_staged;
  logic                    ret_valid;
  logic       [PAGE_W-1:0] ret_page;
  logic                    ret_ready;
  logic       [  PAGE_W:0] free_cnt;
  logic                    bad_free;
  logic                    issue;

  tba_sched_pages #(
      .N_PAGES(POOL_PAGES),
      .PER_JOB(PAGES_PER_SYM),
      .ID_W   (PAGE_W)
  ) u_pages (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_ready     (pages_ready),
      .o_pages     (pages_staged),
      .i_take      (issue),
      .i_free_valid(i_page_free_valid),
      .i_free_page (i_page_free),
      .i_ret_valid (ret_valid),
      .i_ret_page  (ret_page),
      .o_ret_ready (ret_ready),
      .o_free_cnt  (free_cnt),
      .o_bad_free  (bad_free)
  );

  // JOB START
  // A start goes out only after i_job_start_ready was seen high with no start
  // on the port, so the IFFT input has no gap and the start is taken at once.
  // A start due in the flush cycle is not offered, and its pages go back.
  logic                  start_valid_r;
  ifft_job_t             start_r;
  logic                  start_taken;
  logic      [SYM_W-1:0] head_sym;

  assign head_sym = sym_of(head);
  assign issue = head_valid && (state_r[head] == JOB_WAIT) && grid_ok_r[head]
      && sym_desc_ok_r[head_sym] && !start_due_r[head_sym] && !abort_r[head.stream[0]] && pages_ready
      && i_job_start_ready && !start_valid_r && !i_flush && !flushing_r;
  assign start_taken = o_job_start_valid && i_job_start_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= 1'b0;
    end else if (issue) begin
      start_valid_r <= 1'b1;
    end else if (start_taken || i_flush) begin
      start_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      start_r.id        <= head;
      start_r.n_rb      <= sym_n_rb_r[head_sym];
      start_r.first_rb  <= sym_first_rb_r[head_sym];
      start_r.rb_cnt    <= sym_rb_cnt_r[head_sym];
      start_r.fft_shift <= sym_fft_shift_r[head_sym];
      start_r.pages     <= pages_staged;
    end
  end

  assign o_job_start_valid = start_valid_r && !i_flush;
  assign o_job_start = start_r;

  // HAND-OFF AND PAGE RETURN
  logic    [N_JOB-1:0] hand_ok;
  logic    [N_JOB-1:0] zero_map;
  logic    [N_JOB-1:0] ret_req;
  logic                handed;
  job_id_t             handed_job;
  logic                returned;
  job_id_t             returned_job;
  logic                handoff_busy;

  always_comb begin
    for (int job = 0; job < N_JOB; job++) begin
      zero_map[job] = (state_r[job] == JOB_ZERO);
      hand_ok[job]  = (state_r[job] == JOB_DONE) || ((state_r[job] == JOB_ZERO) && !note_r[job]);
      ret_req[job]  = (state_r[job] == JOB_RETURN);
    end
  end

  tba_sched_handoff u_handoff (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_hand_ok     (hand_ok),
      .i_zero        (zero_map),
      .i_ret_req     (ret_req),
      .i_t_start     (sym_t_r),
      .i_cp_len      (sym_cp_len_r),
      .i_gate_len    (sym_gate_len_r),
      .i_last_tx     (sym_last_tx_r),
      .i_win_len     (sym_win_len_r),
      .i_pages_we    (issue),
      .i_pages_job   (head),
      .i_pages       (pages_staged),
      .o_play_valid  (o_play_valid),
      .o_play        (o_play),
      .i_play_ready  (i_play_ready),
      .o_handed      (handed),
      .o_handed_job  (handed_job),
      .o_returned    (returned),
      .o_returned_job(returned_job),
      .o_ret_valid   (ret_valid),
      .o_ret_page    (ret_page),
      .i_ret_ready   (ret_ready),
      .o_busy        (handoff_busy)
  );

  // ZERO NOTICES AND EVENTS
  logic                  note_pick_valid;
  logic      [JOB_W-1:0] note_pick;
  logic                  zero_valid_r;
  job_zero_t             zero_r;
  evt_t                  evt_r;

  always_comb begin
    note_pick_valid = 1'b0;
    note_pick       = '0;
    for (int job = N_JOB - 1; job >= 0; job--) begin
      if (note_r[job]) begin
        note_pick_valid = 1'b1;
        note_pick       = JOB_W'(job);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_valid_r <= 1'b0;
      evt_r        <= '0;
    end else begin
      zero_valid_r    <= note_pick_valid;
      evt_r           <= '0;
      evt_r.grid_late <= note_pick_valid && (note_reason_r[note_pick] == ZERO_GRID_LATE);
      evt_r.late_sym  <= note_pick_valid && (note_reason_r[note_pick] == ZERO_START_LATE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (note_pick_valid) begin
      zero_r.id     <= note_pick;
      zero_r.reason <= note_reason_r[note_pick];
    end
  end

  assign o_job_zero_valid = zero_valid_r;
  assign o_job_zero = zero_r;
  assign o_evt = evt_r;

  // JOB STATE UPDATE
  logic [N_JOB-1:0][SYM_W-1:0] job_sym;
  logic [N_JOB-1:0]            own_issue;
  logic [N_JOB-1:0]            own_done;
  logic [N_JOB-1:0]            own_noted;
  logic [N_JOB-1:0]            own_handed;
  logic [N_JOB-1:0]            own_returned;
  logic [N_JOB-1:0]            own_grid;
  logic [N_JOB-1:0]            own_created;
  logic [N_JOB-1:0]            own_dma_zero;
  logic [N_JOB-1:0]            own_abort;
  logic [N_JOB-1:0]            own_withdrawn;

  always_comb begin
    for (int job = 0; job < N_JOB; job++) begin
      job_sym[job] = sym_of(JOB_W'(job));
      own_issue[job] = issue && (head == JOB_W'(job));
      own_done[job] = job_done_valid_r && (job_done_r == JOB_W'(job));
      own_noted[job] = note_pick_valid && (note_pick == JOB_W'(job));
      own_handed[job] = handed && (handed_job == JOB_W'(job));
      own_returned[job] = returned && (returned_job == JOB_W'(job));
      own_grid[job] = grid_done_valid_r && (grid_done_r == JOB_W'(job));
      own_created[job] = create && (new_sym == job_sym[job]);
      own_abort[job] = abort_r[job_sym[job][SYM_W-1]];
      own_dma_zero[job]  = (desc_valid_r && !desc_r.ok && ({desc_r.car, desc_r.seq} == job_sym[job]))
          || (grid_err_valid_r && (grid_err_r == JOB_W'(job)));
      own_withdrawn[job] = start_valid_r && !start_taken && (start_r.id == JOB_W'(job));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= {N_JOB{JOB_FREE}};
      grid_ok_r <= '0;
      note_r    <= '0;
    end else begin
      for (int job = 0; job < N_JOB; job++) begin
        if (own_noted[job]) begin
          note_r[job] <= 1'b0;
        end
        if (own_grid[job]) begin
          grid_ok_r[job] <= 1'b1;
        end

        unique case (state_r[job])
          JOB_FREE: begin
            if (own_created[job]) begin
              state_r[job]   <= JOB_WAIT;
              grid_ok_r[job] <= 1'b0;
            end
          end
          JOB_WAIT: begin
            if (i_flush) begin
              state_r[job]       <= JOB_DROP;
              note_r[job]        <= 1'b1;
              note_reason_r[job] <= ZERO_ABORT;
            end else if (own_issue[job]) begin
              state_r[job] <= JOB_RUN;
            end else if (own_abort[job]) begin
              state_r[job]       <= JOB_ZERO;
              note_r[job]        <= 1'b1;
              note_reason_r[job] <= ZERO_ABORT;
            end else if (own_dma_zero[job]) begin
              state_r[job] <= JOB_ZERO;
            end else if (grid_due_r[job_sym[job]] && !grid_ok_r[job]) begin
              state_r[job]       <= JOB_ZERO;
              note_r[job]        <= 1'b1;
              note_reason_r[job] <= ZERO_GRID_LATE;
            end else if (start_due_r[job_sym[job]]) begin
              state_r[job]       <= JOB_ZERO;
              note_r[job]        <= 1'b1;
              note_reason_r[job] <= ZERO_START_LATE;
            end
          end
          JOB_RUN: begin
            if (own_done[job]) begin
              state_r[job] <= i_flush ? JOB_RETURN : JOB_DONE;
            end else if (i_flush) begin
              // A start held back by the flush never reaches the IFFT
              if (own_withdrawn[job]) begin
                state_r[job] <= JOB_RETURN;
              end else begin
                state_r[job] <= JOB_DROP_RUN;
              end
            end
          end
          JOB_DONE: begin
            if (own_handed[job]) begin
              state_r[job] <= JOB_FREE;
            end else if (i_flush) begin
              state_r[job] <= JOB_RETURN;
            end
          end
          JOB_ZERO: begin
            if (own_handed[job]) begin
              state_r[job] <= JOB_FREE;
            end else if (i_flush) begin
              state_r[job] <= (note_r[job] && !own_noted[job]) ? JOB_DROP : JOB_FREE;
            end
          end
          JOB_DROP_RUN: begin
            if (own_done[job]) begin
              state_r[job] <= JOB_RETURN;
            end
          end
          JOB_RETURN: begin
            if (own_returned[job]) begin
              state_r[job] <= JOB_FREE;
            end
          end
          JOB_DROP: begin
            if (own_noted[job]) begin
              state_r[job] <= JOB_FREE;
            end
          end
          default: state_r[job] <= JOB_FREE;
        endcase
      end
    end
  end

  // BUSY
  logic busy_r;

  assign busy_now = (|sym_live) || start_valid_r || handoff_busy || sym_valid_r
      || (|req_valid_r) || rec_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= busy_now || i_flush;
    end
  end

  assign o_busy = busy_r;

  // ASSERTIONS
`ifndef SYNTHESIS

  function automatic tm_t start_deadline(job_id_t job);
    return tm_t'(sym_t_r[sym_of(job)]) - tm_t'(START_LEAD_CYC);
  endfunction

  // No waiting job has a start deadline already behind the output time
  function automatic logic waits_in_time();
    for (int job = 0; job < N_JOB; job++) begin
      if (state_r[job] == JOB_WAIT && tm_before(start_deadline(JOB_W'(job)), tm_t'(i_out_time)))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // The started job has the earliest start time, ties to the lower stream
  function automatic logic head_is_earliest(job_id_t id);
    tm_t t_head;
    t_head = tm_t'(sym_t_r[sym_of(id)]);
    for (int job = 0; job < N_JOB; job++) begin
      job_id_t other;
      other = JOB_W'(job);
      if (state_r[job] == JOB_WAIT && other != id) begin
        if (tm_before(tm_t'(sym_t_r[sym_of(other)]), t_head)) return 1'b0;
        if (tm_t'(sym_t_r[sym_of(other)]) == t_head && other.stream < id.stream) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // At most one job per stream holds a complete grid it has not started
  function automatic logic one_grid_per_stream();
    for (int stream = 0; stream < N_STREAM; stream++) begin
      int unsigned n;
      n = 0;
      for (int seq = 0; seq < N_SEQ; seq++) begin
        if (state_r[stream*N_SEQ+seq] == JOB_WAIT && grid_ok_r[stream*N_SEQ+seq]) n++;
      end
      if (n > 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Waiting symbols of one carrier have rising start times in table order
  function automatic logic waits_in_order();
    for (int car = 0; car < N_CAR; car++) begin
      for (int older = 0; older < N_SEQ; older++) begin
        for (int newer = 0; newer < N_SEQ; newer++) begin
          if ((|wait_map[car][older]) && (|wait_map[car][newer])
              && (SEQ_W'(older - next_seq_r[car]) < SEQ_W'(newer - next_seq_r[car]))
              && !tm_before(
                  t_map[car][older], t_map[car][newer]
              ))
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic in_time_ok;
  logic wait_order_ok;
  logic deadlines_ok;
  logic edf_ok;
  logic grid_owner_ok;
  logic taken_in_time;

  // Checks go through signals so that assertions see sampled values
  always_comb begin
    in_time_ok   = waits_in_time();
    deadlines_ok = 1'b1;
    for (int sym = 0; sym < N_SYM; sym++) begin
      if (sym_live[sym] && (sym_start_dl_r[sym] != tm_t'(sym_t_r[sym]) - START_LIMIT))
        deadlines_ok = 1'b0;
    end
    edf_ok        = head_is_earliest(head);
    grid_owner_ok = one_grid_per_stream();
    wait_order_ok = waits_in_order();
    taken_in_time = !tm_before(start_deadline(start_r.id), tm_t'(i_out_time));
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      p_start_in_time : assert (in_time_ok);
      p_deadlines_kept : assert (deadlines_ok);
      p_taken_in_time : assert (!start_taken || taken_in_time);
    end
  end
`else
  a_table_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_valid_r && rec_r.tx) |-> !table_full)
  else $error("tba_sched: job table full, record of carrier %0d dropped", rec_r.car);

  a_start_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_time_ok)
  else $error("tba_sched: a job waits past its start deadline");

  a_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_taken |-> taken_in_time)
  else $error("tba_sched: job %0d taken after its start deadline", start_r.id);

  a_deadlines_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deadlines_ok)
  else $error("tba_sched: stored start deadline differs from its symbol time");

  a_edf_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> edf_ok)
  else $error("tba_sched: job %0d started out of deadline order", head);

  a_wait_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_order_ok)
  else $error("tba_sched: waiting symbols of a carrier out of start order");

  a_slot_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grid_owner_ok)
  else $error("tba_sched: two complete grids wait in one stream");

  a_grid_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grid_done_valid_r |-> (state_r[grid_done_r] != JOB_FREE))
  else $error("tba_sched: grid_done for free job %0d", grid_done_r);

  a_job_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_done_valid_r |-> (state_r[job_done_r] inside {JOB_RUN, JOB_DROP_RUN}))
  else $error("tba_sched: job_done for job %0d that is not running", job_done_r);

  a_start_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_start_valid |-> i_job_start_ready)
  else $error("tba_sched: job start not taken in its first cycle");

  a_sym_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sym_valid && !i_sym_ready) |=> (i_flush || (o_sym_valid && $stable(
      o_sym
  ))))
  else $error("tba_sched: symbol request changed before it was taken");

  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_flush || flushing_r) |-> !(o_sym_valid || o_job_start_valid || o_play_valid))
  else $error("tba_sched: transfer of the old lock offered during a flush");

  a_req_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) create |-> !req_valid_r[rec_r.car])
  else $error("tba_sched: symbol request of carrier %0d overwritten", rec_r.car);

  a_page_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_free)
  else $error("tba_sched: page %0d freed but not given", i_page_free);

  a_free_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_cnt) <= POOL_PAGES)
  else $error("tba_sched: free count %0d above the pool", free_cnt);
`endif
`endif

endmodule
