// Formal harness of the scheduler's hand-off, grid ownership and job accounting on the full job table.
module tba_sched_handoff_fv
  import tba_pkg::*;
(
    input logic                   i_clk,
    input cyc_t                   i_out_time,
    input logic                   i_rec_valid,
    input sym_rec_t               i_rec,
    input logic                   i_flush,
    input logic      [ N_CAR-1:0] i_abort,
    input logic                   i_sym_ready,
    input logic                   i_desc_res_valid,
    input desc_res_t              i_desc_res,
    input logic                   i_grid_done_valid,
    input job_id_t                i_grid_done,
    input logic                   i_grid_err_valid,
    input job_id_t                i_grid_err,
    input logic                   i_job_start_ready,
    input logic                   i_job_done_valid,
    input job_id_t                i_job_done,
    input logic                   i_play_ready,
    input logic                   i_page_free_valid,
    input logic      [PAGE_W-1:0] i_page_free
);

  localparam int unsigned N_JOB = N_STREAM * N_SEQ;
  localparam int unsigned JOB_W = STREAM_W + SEQ_W;
  localparam int unsigned N_SYM = N_CAR * N_SEQ;
  localparam int unsigned SYM_W = $clog2(N_SYM);
  localparam int unsigned TICKET_W = SEQ_W + 1;  // counts up to N_SEQ jobs apart

  // Job states of tba_sched by value
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_RUN = 3'd2;
  localparam logic [2:0] ST_DONE = 3'd3;
  localparam logic [2:0] ST_ZERO = 3'd4;
  localparam logic [2:0] ST_DROP_RUN = 3'd5;
  localparam logic [2:0] ST_RETURN = 3'd6;
  localparam logic [2:0] ST_DROP = 3'd7;

  typedef logic [TICKET_W-1:0] ticket_t;

  function automatic logic earlier(cyc_t a, cyc_t b);
    return $signed(a - b) < 0;
  endfunction

  function automatic logic [SYM_W-1:0] sym_of(job_id_t id);
    return {id.stream[0], id.seq};
  endfunction

  logic      rst_n = 1'b0;
  logic      busy;
  logic      sym_valid;
  dma_sym_t  sym;
  logic      zero_valid;
  job_zero_t zero;
  logic      start_valid;
  ifft_job_t start;
  logic      play_valid;
  play_t     play;
  evt_t      evt;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end

  // JOB TABLE VIEW AND BOOKKEEPING
  logic    [   N_JOB-1:0][         2:0] state;
  logic    [   N_JOB-1:0]               normal;  // wait, run, done or zero
  logic    [   N_JOB-1:0]               handable;
  logic                                 taken;
  logic                                 accept;
  job_id_t                              play_id;
  cyc_t    [   N_JOB-1:0]               job_t;
  logic    [   N_JOB-1:0][STREAM_W-1:0] job_stream;
  logic    [   N_JOB-1:0]               pend;  // created, not yet handed off or flushed
  logic    [   N_JOB-1:0]               started;  // start taken since creation
  logic    [   N_JOB-1:0]               running;  // start taken, done not yet seen
  ticket_t [   N_JOB-1:0]               ticket;
  ticket_t [   N_CAR-1:0]               create_cnt;
  ticket_t [N_STREAM-1:0]               hand_cnt;
  logic    [N_STREAM-1:0]               held;
  job_id_t [N_STREAM-1:0]               holder;

  assign state   = u_dut.state_r;
  assign play_id = play.id;

  tba_sched_handoff_model u_model (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_flush          (i_flush),
      .i_abort          (i_abort),
      .i_desc_res_valid (i_desc_res_valid),
      .i_desc_res       (i_desc_res),
      .i_grid_done_valid(i_grid_done_valid),
      .i_grid_done      (i_grid_done),
      .i_job_done_valid (i_job_done_valid),
      .i_job_done       (i_job_done),
      .i_zero_valid     (zero_valid),
      .i_zero           (zero),
      .i_start_valid    (start_valid),
      .i_start          (start),
      .i_start_ready    (i_job_start_ready),
      .i_play_valid     (play_valid),
      .i_play           (play),
      .i_play_ready     (i_play_ready),
      .i_state          (u_dut.state_r),
      .i_note           (u_dut.note_r),
      .i_sym_t          (u_dut.sym_t_r),
      .i_create         (u_dut.create),
      .i_new_sym        (u_dut.new_sym),
      .i_create_car     (u_dut.rec_r.car),
      .o_normal         (normal),
      .o_handable       (handable),
      .o_taken          (taken),
      .o_accept         (accept),
      .o_job_t          (job_t),
      .o_job_stream     (job_stream),
      .o_pend           (pend),
      .o_started        (started),
      .o_running        (running),
      .o_ticket         (ticket),
      .o_create_cnt     (create_cnt),
      .o_hand_cnt       (hand_cnt),
      .o_held           (held),
      .o_holder         (holder)
  );

  // PAGES OF ONE JOB
  // The watched job is any job, fixed for the whole run: a register with no
  // reset that keeps its value, so its initial value is free.
  job_id_t    watch;
  page_list_t watch_pages;

  always_ff @(posedge i_clk) begin
    watch <= watch;
    if (u_dut.issue && (u_dut.head == watch)) begin
      watch_pages <= u_dut.pages_staged;
    end
  end

  // ENVIRONMENT
  // tba_grid takes a start in the cycle it is offered, and tba_fft reports
  // done once per start taken. tba_dma reports a grid only for a job that
  // waits or still owes its zero notice, when the stream slot is free or
  // already its own, and a read error only for a grid it has not delivered.
  // The timer issues the records of a carrier in time order, so a new record
  // starts after every symbol of its carrier in the table.
  always_comb begin
    if (rst_n) begin
      if (start_valid) assume (i_job_start_ready);
      if (i_job_done_valid) assume (running[i_job_done]);
      if (i_grid_done_valid)
        assume (((state[i_grid_done] == ST_WAIT) || u_dut.note_r[i_grid_done])
            && (!held[i_grid_done.stream] || (holder[i_grid_done.stream] == i_grid_done)));
      if (i_grid_err_valid)
        assume (!(held[i_grid_err.stream] && (holder[i_grid_err.stream] == i_grid_err)));
      if (u_dut.rec_valid_r && u_dut.rec_r.tx) begin
        for (int job = 0; job < N_JOB; job++) begin
          if (normal[job] && (job_stream[job][0] == u_dut.rec_r.car))
            assume (earlier(job_t[job], u_dut.rec_r.t_start));
        end
      end
    end
  end

  // PROPERTIES
  logic hand_once_ok;
  logic hand_order_ok;
  logic hand_time_ok;
  logic hand_fields_ok;
  logic hand_kind_ok;
  logic no_loss_ok;
  logic no_stall_ok;
  logic grid_holder_ok;
  logic zero_unstarted_ok;
  logic start_pages_ok;
  logic flush_quiet_ok;

  always_comb begin
    job_id_t id;
    logic    oldest_ready;
    logic    zero_ok;
    logic    done_ok;
    id = play_id;

    hand_once_ok = pend[id];
    hand_order_ok = (ticket[id] == hand_cnt[id.stream]);
    hand_fields_ok = (play.t_start == job_t[id]) && (play.cp_len == u_dut.sym_cp_len_r[sym_of(id)])
        && (play.gate_len == u_dut.sym_gate_len_r[sym_of(id)]) &&
        (play.last_tx == u_dut.sym_last_tx_r[sym_of(id)]) &&
        (play.win_len == u_dut.sym_win_len_r[sym_of(id)]);
    zero_ok = (state[id] == ST_ZERO) && !u_dut.note_r[id] && !started[id];
    done_ok = (state[id] == ST_DONE) && started[id];
    if (play.zero) hand_kind_ok = zero_ok && (play.pages == '0);
    else hand_kind_ok = done_ok && ((id != watch) || (play.pages == watch_pages));

    // Every other job of the stream still to be handed off starts later
    hand_time_ok = 1'b1;
    for (int job = 0; job < N_JOB; job++) begin
      if (normal[job] && (job_stream[job] == id.stream) && (JOB_W'(job) != id) && !earlier(
              play.t_start, job_t[job]
          ))
        hand_time_ok = 1'b0;
    end

    // A job leaves the table only by its hand-off or a flush
    no_loss_ok   = (pend == normal);

    // The oldest job of a stream, once done or zero, is picked when the
    // hand-off pipeline is empty
    oldest_ready = 1'b0;
    for (int job = 0; job < N_JOB; job++) begin
      if (pend[job] && handable[job] && (ticket[job] == hand_cnt[job_stream[job]]))
        oldest_ready = 1'b1;
    end
    no_stall_ok = !oldest_ready || u_dut.u_handoff.fetch_r || u_dut.u_handoff.play_valid_r
        || i_flush || u_dut.u_handoff.start_pick;

    grid_holder_ok = 1'b1;
    for (int job = 0; job < N_JOB; job++) begin
      job_id_t jid;
      logic    has_grid;
      logic    desc_fail;
      logic    leaving;
      jid = JOB_W'(job);
      has_grid = u_dut.grid_ok_r[job] || (u_dut.grid_done_valid_r && (u_dut.grid_done_r == jid));
      desc_fail = u_dut.desc_valid_r && !u_dut.desc_r.ok
          && ({u_dut.desc_r.car, u_dut.desc_r.seq} == sym_of(jid));
      leaving = i_flush || u_dut.abort_r[jid.stream[0]] || desc_fail;
      if ((state[job] == ST_WAIT) && has_grid && !leaving
          && !(held[jid.stream] && (holder[jid.stream] == jid)))
        grid_holder_ok = 1'b0;
    end

    zero_unstarted_ok = !started[zero.id];
    start_pages_ok = (start.id != watch) || (start.pages == watch_pages);

    // Nothing of the old lock is offered from the flush cycle to the drain's end
    flush_quiet_ok = !(i_flush || u_dut.flushing_r) || !(sym_valid || start_valid || play_valid);
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      p_hand_once : assert (!accept || hand_once_ok);
      p_hand_order : assert (!accept || hand_order_ok);
      p_hand_time : assert (!accept || hand_time_ok);
      p_hand_fields : assert (!accept || hand_fields_ok);
      p_hand_kind : assert (!accept || hand_kind_ok);
      p_no_loss : assert (no_loss_ok);
      p_no_stall : assert (no_stall_ok);
      p_one_grid : assert (u_dut.grid_owner_ok);
      p_grid_holder : assert (grid_holder_ok);
      p_zero_unstarted : assert (!zero_valid || zero_unstarted_ok);
      p_start_pages : assert (!start_valid || start_pages_ok);
      p_flush_quiet : assert (flush_quiet_ok);
    end
  end

  // INDUCTION LEMMAS
  // They tie the bookkeeping to the pointers of tba_sched and the hand-off:
  // the jobs of a stream still to be handed off sit in the table positions
  // from the hand-off pointer on with consecutive tickets, nothing is in the
  // table but flushed jobs and no request or start is held while a flush
  // drains, and every register of the hand-off and start paths names a job
  // in the matching state.
  logic [N_STREAM-1:0][SEQ_W-1:0] hand_ptr;
  logic [   N_CAR-1:0][SEQ_W-1:0] create_ptr;
  logic                           any_flushed;
  logic                           draining;
  logic                           counts_clear;
  logic                           pointers_ok;
  logic                           tickets_ok;
  logic                           flush_ok;
  logic                           started_ok;
  logic                           running_ok;
  logic                           notes_ok;
  logic                           fetch_ok;
  logic                           play_ok;
  logic                           table_pages_ok;
  logic                           time_order_ok;
  logic                           holder_ok;

  always_comb begin
    pointers_ok = 1'b1;
    for (int stream = 0; stream < N_STREAM; stream++) begin
      hand_ptr[stream] = u_dut.u_handoff.next_seq_r[stream];
      if ((hand_ptr[stream] != hand_cnt[stream][SEQ_W-1:0])
          || (ticket_t'(create_cnt[stream%N_CAR] - hand_cnt[stream]) > ticket_t'(N_SEQ)))
        pointers_ok = 1'b0;
    end
    for (int car = 0; car < N_CAR; car++) begin
      create_ptr[car] = u_dut.next_seq_r[car];
      if (create_ptr[car] != create_cnt[car][SEQ_W-1:0]) pointers_ok = 1'b0;
    end

    tickets_ok = 1'b1;
    for (int job = 0; job < N_JOB; job++) begin
      job_id_t    jid;
      logic [SEQ_W-1:0] offset;
      ticket_t    outstanding;
      jid = JOB_W'(job);
      offset = jid.seq - hand_ptr[jid.stream];
      outstanding = create_cnt[jid.stream[0]] - hand_cnt[jid.stream];
      if (normal[job] != (ticket_t'(offset) < outstanding)) tickets_ok = 1'b0;
      if (normal[job] && (ticket[job] != hand_cnt[jid.stream] + ticket_t'(offset)))
        tickets_ok = 1'b0;
    end

    any_flushed = 1'b0;
    for (int job = 0; job < N_JOB; job++) begin
      if ((state[job] == ST_DROP_RUN) || (state[job] == ST_RETURN) || (state[job] == ST_DROP))
        any_flushed = 1'b1;
    end
    draining = any_flushed || u_dut.flushing_r;
    counts_clear = (create_cnt == '0) && (hand_cnt == '0);
    flush_ok = (!any_flushed || u_dut.flushing_r) && (!draining || counts_clear)
        && (!u_dut.rec_valid_r || !u_dut.flushing_r)
        && (!u_dut.flushing_r || (!u_dut.sym_valid_r && (u_dut.req_valid_r == '0)
            && !u_dut.start_valid_r));

    started_ok = 1'b1;
    running_ok = 1'b1;
    notes_ok = 1'b1;
    for (int job = 0; job < N_JOB; job++) begin
      logic on_port;
      logic done_due;
      logic in_ifft;
      logic was_started;
      logic zero_like;
      on_port = u_dut.start_valid_r && (start.id == JOB_W'(job));
      done_due = u_dut.job_done_valid_r && (u_dut.job_done_r == JOB_W'(job));
      in_ifft = (state[job] == ST_RUN) || (state[job] == ST_DROP_RUN);
      was_started = ((state[job] == ST_RUN) && !on_port) || (state[job] == ST_DONE);
      zero_like = (state[job] == ST_ZERO) || (state[job] == ST_DROP);

      if (normal[job] && (started[job] != was_started)) started_ok = 1'b0;
      if (running[job] && !in_ifft) running_ok = 1'b0;
      if ((state[job] == ST_RUN) && !(running[job] || on_port || done_due)) running_ok = 1'b0;
      if ((state[job] == ST_DROP_RUN) && !(running[job] || done_due)) running_ok = 1'b0;
      if (done_due && (running[job] || !in_ifft)) running_ok = 1'b0;
      if (on_port && ((state[job] != ST_RUN) || running[job])) running_ok = 1'b0;
      if (u_dut.note_r[job] && (!zero_like || started[job])) notes_ok = 1'b0;
    end
    if (zero_valid && started[zero.id]) notes_ok = 1'b0;

    begin
      job_id_t fid;
      fid = u_dut.u_handoff.fetch_job_r;
      fetch_ok = !u_dut.u_handoff.fetch_r
          || (!u_dut.u_handoff.play_valid_r && (fid.seq == hand_ptr[fid.stream]) && handable[fid]
              && ((fid != watch) || (state[fid] != ST_DONE)
                  || (u_dut.u_handoff.tab_rdata == watch_pages)));
    end
    play_ok = !u_dut.u_handoff.play_valid_r
        || ((play_id.seq == hand_ptr[play_id.stream]) && handable[play_id] && hand_fields_ok
            && (play.zero == (state[play_id] == ST_ZERO)) && (!play.zero || (play.pages == '0))
            && (play.zero || (play_id != watch) || (play.pages == watch_pages)));
    table_pages_ok = !((state[watch] == ST_RUN) || (state[watch] == ST_DONE))
        || (u_dut.u_handoff.u_page_table.mem_r[watch] == watch_pages);

    time_order_ok = 1'b1;
    for (int car = 0; car < N_CAR; car++) begin
      for (int older = 0; older < N_SEQ; older++) begin
        for (int newer = 0; newer < N_SEQ; newer++) begin
          logic live_older;
          logic live_newer;
          live_older = 1'b0;
          live_newer = 1'b0;
          for (int ant = 0; ant < N_ANT; ant++) begin
            if (normal[(ant*N_CAR+car)*N_SEQ+older]) live_older = 1'b1;
            if (normal[(ant*N_CAR+car)*N_SEQ+newer]) live_newer = 1'b1;
          end
          if (live_older && live_newer
              && (SEQ_W'(older - create_ptr[car]) < SEQ_W'(newer - create_ptr[car]))
              && !earlier(
                  u_dut.sym_t_r[car*N_SEQ+older], u_dut.sym_t_r[car*N_SEQ+newer]
              ))
            time_order_ok = 1'b0;
        end
      end
    end

    holder_ok = 1'b1;
    for (int stream = 0; stream < N_STREAM; stream++) begin
      if (held[stream] && (holder[stream].stream != STREAM_W'(stream))) holder_ok = 1'b0;
    end
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      h_pointers : assert (pointers_ok);
      h_tickets : assert (tickets_ok);
      h_flush : assert (flush_ok);
      h_started : assert (started_ok);
      h_running : assert (running_ok);
      h_notes : assert (notes_ok);
      h_fetch : assert (fetch_ok);
      h_play : assert (play_ok);
      h_table_pages : assert (table_pages_ok);
      h_time_order : assert (time_order_ok);
      h_holder : assert (holder_ok);
    end
  end

  // REACHABILITY
  // A stream whose job is running or done while its next job holds its grid
  logic grid_next;

  always_comb begin
    grid_next = 1'b0;
    for (int job = 0; job < N_JOB; job++) begin
      if ((state[job] == ST_WAIT) && u_dut.grid_ok_r[job]) begin
        for (int other = 0; other < N_JOB; other++) begin
          if ((job_stream[other] == job_stream[job])
              && ((state[other] == ST_RUN) || (state[other] == ST_DONE)))
            grid_next = 1'b1;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      c_hand_done : cover (accept && !play.zero);
      c_hand_zero : cover (accept && play.zero);
      c_grid_next : cover (grid_next);
      c_flushed_run : cover (state[0] == ST_DROP_RUN);
      c_second_hand : cover (accept && (hand_cnt[play_id.stream] == ticket_t'(1)));
    end
  end

  tba_sched u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_out_time       (i_out_time),
      .i_rec_valid      (i_rec_valid),
      .i_rec            (i_rec),
      .i_flush          (i_flush),
      .i_abort          (i_abort),
      .o_busy           (busy),
      .o_sym_valid      (sym_valid),
      .o_sym            (sym),
      .i_sym_ready      (i_sym_ready),
      .i_desc_res_valid (i_desc_res_valid),
      .i_desc_res       (i_desc_res),
      .i_grid_done_valid(i_grid_done_valid),
      .i_grid_done      (i_grid_done),
      .i_grid_err_valid (i_grid_err_valid),
      .i_grid_err       (i_grid_err),
      .o_job_zero_valid (zero_valid),
      .o_job_zero       (zero),
      .o_job_start_valid(start_valid),
      .o_job_start      (start),
      .i_job_start_ready(i_job_start_ready),
      .i_job_done_valid (i_job_done_valid),
      .i_job_done       (i_job_done),
      .o_play_valid     (play_valid),
      .o_play           (play),
      .i_play_ready     (i_play_ready),
      .i_page_free_valid(i_page_free_valid),
      .i_page_free      (i_page_free),
      .o_evt            (evt)
  );

endmodule
