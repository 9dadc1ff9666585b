module tba_sched_handoff_sva
  import tba_pkg::*;
#(
    parameter int unsigned N_JOB = N_STREAM * N_SEQ,
    parameter int unsigned JOB_W = STREAM_W + SEQ_W,
    parameter int unsigned N_SYM = N_CAR * N_SEQ,
    parameter int unsigned SYM_W = $clog2(N_SYM)
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    // scheduler ports
    input logic                         i_flush_in,
    input logic       [N_CAR-1:0]       i_abort_in,
    input logic                         i_desc_res_valid,
    input desc_res_t                    i_desc_res,
    input logic                         i_grid_done_valid,
    input job_id_t                      i_grid_done,
    input logic                         i_zero_valid,
    input job_zero_t                    i_zero,
    input logic                         i_start_valid,
    input ifft_job_t                    i_start,
    input logic                         i_start_ready,
    input logic                         i_job_done_valid,
    input job_id_t                      i_job_done,
    input logic                         i_play_valid,
    input play_t                        i_play,
    input logic                         i_play_ready,
    // input registers
    input logic       [N_CAR-1:0]       i_abort_r,
    input logic                         i_desc_valid_r,
    input desc_res_t                    i_desc_r,
    input logic                         i_grid_done_valid_r,
    input job_id_t                      i_grid_done_r,
    // job and symbol tables
    input logic       [N_JOB-1:0][ 2:0] i_state,
    input logic       [N_JOB-1:0]       i_note,
    input logic       [N_JOB-1:0]       i_grid_ok,
    input cyc_t       [N_SYM-1:0]       i_sym_t,
    input logic       [N_SYM-1:0][ 9:0] i_sym_cp_len,
    input logic       [N_SYM-1:0][11:0] i_sym_gate_len,
    input logic       [N_SYM-1:0]       i_sym_last_tx,
    input logic       [N_SYM-1:0][ 6:0] i_sym_win_len,
    // creation and start
    input logic                         i_create,
    input logic       [SYM_W-1:0]       i_new_sym,
    input logic                         i_create_car,
    input logic                         i_issue,
    input job_id_t                      i_head,
    input page_list_t                   i_pages_staged,
    // hand-off pipeline
    input logic                         i_fetch,
    input logic                         i_start_pick
);

  localparam int unsigned TICKET_W = SEQ_W + 1;  // counts up to N_SEQ jobs apart

  // Job states of tba_sched by value
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_DONE = 3'd3;
  localparam logic [2:0] ST_ZERO = 3'd4;

  typedef logic [TICKET_W-1:0] ticket_t;

  function automatic logic earlier(cyc_t a, cyc_t b);
    return $signed(a - b) < 0;
  endfunction

  function automatic logic [SYM_W-1:0] sym_of(job_id_t id);
    return {id.stream[0], id.seq};
  endfunction

  // JOB TABLE VIEW AND BOOKKEEPING
  logic    [   N_JOB-1:0]               normal;  // wait, run, done or zero
  logic    [   N_JOB-1:0]               handable;
  logic                                 taken;
  logic                                 accept;
  job_id_t                              play_id;
  cyc_t    [   N_JOB-1:0]               job_t;
  logic    [   N_JOB-1:0][STREAM_W-1:0] job_stream;
  logic    [   N_JOB-1:0]               pend;  // created, not yet handed off or flushed
  logic    [   N_JOB-1:0]               started;  // start taken since creation
  ticket_t [   N_JOB-1:0]               ticket;
  ticket_t [   N_CAR-1:0]               create_cnt;
  ticket_t [N_STREAM-1:0]               hand_cnt;
  logic    [N_STREAM-1:0]               held;
  job_id_t [N_STREAM-1:0]               holder;

  assign play_id = i_play.id;

  tba_sched_handoff_model #(
      .N_JOB   (N_JOB),
      .JOB_W   (JOB_W),
      .N_SYM   (N_SYM),
      .SYM_W   (SYM_W),
      .TICKET_W(TICKET_W)
  ) u_model (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush_in),
      .i_abort          (i_abort_in),
      .i_desc_res_valid (i_desc_res_valid),
      .i_desc_res       (i_desc_res),
      .i_grid_done_valid(i_grid_done_valid),
      .i_grid_done      (i_grid_done),
      .i_job_done_valid (i_job_done_valid),
      .i_job_done       (i_job_done),
      .i_zero_valid     (i_zero_valid),
      .i_zero           (i_zero),
      .i_start_valid    (i_start_valid),
      .i_start          (i_start),
      .i_start_ready    (i_start_ready),
      .i_play_valid     (i_play_valid),
      .i_play           (i_play),
      .i_play_ready     (i_play_ready),
      .i_state          (i_state),
      .i_note           (i_note),
      .i_sym_t          (i_sym_t),
      .i_create         (i_create),
      .i_new_sym        (i_new_sym),
      .i_create_car     (i_create_car),
      .o_normal         (normal),
      .o_handable       (handable),
      .o_taken          (taken),
      .o_accept         (accept),
      .o_job_t          (job_t),
      .o_job_stream     (job_stream),
      .o_pend           (pend),
      .o_started        (started),
      .o_running        (),
      .o_ticket         (ticket),
      .o_create_cnt     (create_cnt),
      .o_hand_cnt       (hand_cnt),
      .o_held           (held),
      .o_holder         (holder)
  );

  // PAGES AT START
  // The prover watches one free job, while simulation records every job.
  page_list_t [N_JOB-1:0] start_pages;

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      start_pages[i_head] <= i_pages_staged;
    end
  end

  // CHECKS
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

  always_comb begin
    job_id_t id;
    logic    oldest_ready;
    logic    zero_ok;
    logic    done_ok;
    id = play_id;

    hand_once_ok = pend[id];
    hand_order_ok = (ticket[id] == hand_cnt[id.stream]);
    hand_fields_ok = (i_play.t_start == job_t[id]) && (i_play.cp_len == i_sym_cp_len[sym_of(id)]) &&
        (i_play.gate_len == i_sym_gate_len[sym_of(id)]) &&
        (i_play.last_tx == i_sym_last_tx[sym_of(id)]) &&
        (i_play.win_len == i_sym_win_len[sym_of(id)]);
    zero_ok = (i_state[id] == ST_ZERO) && !i_note[id] && !started[id];
    done_ok = (i_state[id] == ST_DONE) && started[id];
    if (i_play.zero) hand_kind_ok = zero_ok && (i_play.pages == '0);
    else hand_kind_ok = done_ok && (i_play.pages == start_pages[id]);

    // Other jobs of the stream still to go start later
    hand_time_ok = 1'b1;
    for (int job = 0; job < N_JOB; job++) begin
      if (normal[job] && (job_stream[job] == id.stream) && (JOB_W'(job) != id) && !earlier(
              i_play.t_start, job_t[job]
          ))
        hand_time_ok = 1'b0;
    end

    no_loss_ok   = (pend == normal);

    // Oldest job of a stream done or zero
    oldest_ready = 1'b0;
    for (int job = 0; job < N_JOB; job++) begin
      if (pend[job] && handable[job] && (ticket[job] == hand_cnt[job_stream[job]]))
        oldest_ready = 1'b1;
    end
    no_stall_ok = !oldest_ready || i_fetch || i_play_valid || i_flush_in || i_start_pick;

    grid_holder_ok = 1'b1;
    for (int job = 0; job < N_JOB; job++) begin
      job_id_t jid;
      logic    has_grid;
      logic    desc_fail;
      logic    leaving;
      jid = JOB_W'(job);
      has_grid = i_grid_ok[job] || (i_grid_done_valid_r && (i_grid_done_r == jid));
      desc_fail = i_desc_valid_r && !i_desc_r.ok && ({i_desc_r.car, i_desc_r.seq} == sym_of(jid));
      leaving = i_flush_in || i_abort_r[jid.stream[0]] || desc_fail;
      if ((i_state[job] == ST_WAIT) && has_grid && !leaving
          && !(held[jid.stream] && (holder[jid.stream] == jid)))
        grid_holder_ok = 1'b0;
    end

    zero_unstarted_ok = !started[i_zero.id];
    start_pages_ok = (i_start.pages == start_pages[i_start.id]);
  end

  // ASSERTIONS
  a_hand_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> hand_once_ok)
  else $error("tba_sched: job %0d handed off twice or never created", play_id);

  a_hand_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> hand_order_ok)
  else $error("tba_sched: job %0d handed off out of creation order", play_id);

  a_hand_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> hand_time_ok)
  else $error("tba_sched: job %0d handed off after a later symbol of its stream", play_id);

  a_hand_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> hand_fields_ok)
  else $error("tba_sched: hand-off of job %0d differs from its symbol", play_id);

  a_hand_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> hand_kind_ok)
  else $error("tba_sched: job %0d handed off in the wrong state or with wrong pages", play_id);

  a_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_loss_ok)
  else $error("tba_sched: job table differs from the created jobs not yet handed off");

  a_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_stall_ok)
  else $error("tba_sched: oldest ready job not picked by an idle hand-off");

  a_grid_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grid_holder_ok)
  else $error("tba_sched: a waiting job holds a grid without its stream slot");

  a_zero_unstarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_valid |-> zero_unstarted_ok)
  else $error("tba_sched: zero notice for started job %0d", i_zero.id);

  a_start_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> start_pages_ok)
  else $error("tba_sched: start of job %0d differs from the pages given at issue", i_start.id);

endmodule

bind tba_sched tba_sched_handoff_sva u_handoff_sva (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_flush_in         (i_flush),
    .i_abort_in         (i_abort),
    .i_desc_res_valid   (i_desc_res_valid),
    .i_desc_res         (i_desc_res),
    .i_grid_done_valid  (i_grid_done_valid),
    .i_grid_done        (i_grid_done),
    .i_zero_valid       (o_job_zero_valid),
    .i_zero             (o_job_zero),
    .i_start_valid      (o_job_start_valid),
    .i_start            (o_job_start),
    .i_start_ready      (i_job_start_ready),
    .i_job_done_valid   (i_job_done_valid),
    .i_job_done         (i_job_done),
    .i_play_valid       (o_play_valid),
    .i_play             (o_play),
    .i_play_ready       (i_play_ready),
    .i_abort_r          (abort_r),
    .i_desc_valid_r     (desc_valid_r),
    .i_desc_r           (desc_r),
    .i_grid_done_valid_r(grid_done_valid_r),
    .i_grid_done_r      (grid_done_r),
    .i_state            (state_r),
    .i_note             (note_r),
    .i_grid_ok          (grid_ok_r),
    .i_sym_t            (sym_t_r),
    .i_sym_cp_len       (sym_cp_len_r),
    .i_sym_gate_len     (sym_gate_len_r),
    .i_sym_last_tx      (sym_last_tx_r),
    .i_sym_win_len      (sym_win_len_r),
    .i_create           (create),
    .i_new_sym          (new_sym),
    .i_create_car       (rec_r.car),
    .i_issue            (issue),
    .i_head             (head),
    .i_pages_staged     (pages_staged),
    .i_fetch            (u_handoff.fetch_r),
    .i_start_pick       (u_handoff.start_pick)
);
