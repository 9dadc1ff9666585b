module tba_sched_handoff_model
  import tba_pkg::*;
#(
    parameter int unsigned N_JOB    = N_STREAM * N_SEQ,
    parameter int unsigned JOB_W    = STREAM_W + SEQ_W,
    parameter int unsigned N_SYM    = N_CAR * N_SEQ,
    parameter int unsigned SYM_W    = $clog2(N_SYM),
    parameter int unsigned TICKET_W = SEQ_W + 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // scheduler ports
    input  logic                                   i_flush,
    input  logic      [   N_CAR-1:0]               i_abort,
    input  logic                                   i_desc_res_valid,
    input  desc_res_t                              i_desc_res,
    input  logic                                   i_grid_done_valid,
    input  job_id_t                                i_grid_done,
    input  logic                                   i_job_done_valid,
    input  job_id_t                                i_job_done,
    input  logic                                   i_zero_valid,
    input  job_zero_t                              i_zero,
    input  logic                                   i_start_valid,
    input  ifft_job_t                              i_start,
    input  logic                                   i_start_ready,
    input  logic                                   i_play_valid,
    input  play_t                                  i_play,
    input  logic                                   i_play_ready,
    // scheduler state
    input  logic      [   N_JOB-1:0][         2:0] i_state,
    input  logic      [   N_JOB-1:0]               i_note,
    input  cyc_t      [   N_SYM-1:0]               i_sym_t,
    input  logic                                   i_create,
    input  logic      [   SYM_W-1:0]               i_new_sym,
    input  logic                                   i_create_car,
    // job table view
    output logic      [   N_JOB-1:0]               o_normal,
    output logic      [   N_JOB-1:0]               o_handable,
    output logic                                   o_taken,
    output logic                                   o_accept,
    output cyc_t      [   N_JOB-1:0]               o_job_t,
    output logic      [   N_JOB-1:0][STREAM_W-1:0] o_job_stream,
    // bookkeeping
    output logic      [   N_JOB-1:0]               o_pend,
    output logic      [   N_JOB-1:0]               o_started,
    output logic      [   N_JOB-1:0]               o_running,
    output logic      [   N_JOB-1:0][TICKET_W-1:0] o_ticket,
    output logic      [   N_CAR-1:0][TICKET_W-1:0] o_create_cnt,
    output logic      [N_STREAM-1:0][TICKET_W-1:0] o_hand_cnt,
    // grid slots
    output logic      [N_STREAM-1:0]               o_held,
    output job_id_t   [N_STREAM-1:0]               o_holder
);

  // Job states of tba_sched by value
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_RUN = 3'd2;
  localparam logic [2:0] ST_DONE = 3'd3;
  localparam logic [2:0] ST_ZERO = 3'd4;

  function automatic logic [SYM_W-1:0] sym_of(job_id_t id);
    return {id.stream[0], id.seq};
  endfunction

  // JOB TABLE VIEW
  logic    [N_JOB-1:0] created;
  job_id_t             play_id;

  assign o_taken  = i_start_valid && i_start_ready;
  assign o_accept = i_play_valid && i_play_ready;
  assign play_id  = i_play.id;

  always_comb begin
    for (int job = 0; job < N_JOB; job++) begin
      job_id_t id;
      id = JOB_W'(job);
      o_normal[job] = (i_state[job] == ST_WAIT) || (i_state[job] == ST_RUN)
          || (i_state[job] == ST_DONE) || (i_state[job] == ST_ZERO);
      o_handable[job] = (i_state[job] == ST_DONE) || ((i_state[job] == ST_ZERO) && !i_note[job]);
      created[job] = i_create && (i_new_sym == sym_of(id));
      o_job_t[job] = i_sym_t[sym_of(id)];
      o_job_stream[job] = id.stream;
    end
  end

  // TICKETS AND COUNTS
  // A created job draws a ticket from its carrier's count, and the hand-off
  // of a stream must carry that stream's next ticket.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pend       <= '0;
      o_started    <= '0;
      o_running    <= '0;
      o_create_cnt <= '0;
      o_hand_cnt   <= '0;
    end else begin
      for (int job = 0; job < N_JOB; job++) begin
        if (created[job]) begin
          o_pend[job]    <= 1'b1;
          o_started[job] <= 1'b0;
        end
        if (o_accept && (play_id == JOB_W'(job))) begin
          o_pend[job] <= 1'b0;
        end
        if (i_flush) begin
          o_pend[job] <= 1'b0;
        end
        if (o_taken && (i_start.id == JOB_W'(job))) begin
          o_started[job] <= 1'b1;
          o_running[job] <= 1'b1;
        end
        if (i_job_done_valid && (i_job_done == JOB_W'(job))) begin
          o_running[job] <= 1'b0;
        end
      end

      if (i_flush) begin
        o_create_cnt <= '0;
        o_hand_cnt   <= '0;
      end else begin
        if (i_create) begin
          o_create_cnt[i_create_car] <= o_create_cnt[i_create_car] + 1'b1;
        end
        if (o_accept) begin
          o_hand_cnt[play_id.stream] <= o_hand_cnt[play_id.stream] + 1'b1;
        end
      end
    end
  end

  // Tickets are read only for created jobs
  always_ff @(posedge i_clk) begin
    for (int job = 0; job < N_JOB; job++) begin
      if (created[job]) begin
        o_ticket[job] <= o_create_cnt[(job/N_SEQ)%N_CAR];
      end
    end
  end

  // GRID SLOTS
  // Slot s is held from the grid_done of a job of stream s until that job's
  // start is taken, its zero notice goes out, its descriptor fails, its
  // carrier aborts, a flush, or the job leaves the table. tba_dma releases a
  // slot on fewer events than these, so the model allows more behaviour.
  logic [N_STREAM-1:0] release_now;

  always_comb begin
    for (int stream = 0; stream < N_STREAM; stream++) begin
      job_id_t id;
      logic    desc_fail;
      id = o_holder[stream];
      desc_fail = i_desc_res_valid && !i_desc_res.ok &&
          ({i_desc_res.car, i_desc_res.seq} == sym_of(id));
      release_now[stream] = (o_taken && (i_start.id == id)) || (i_zero_valid && (i_zero.id == id))
          || desc_fail || i_abort[id.stream[0]] || i_flush || (i_state[id] == ST_FREE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_held <= '0;
    end else begin
      for (int stream = 0; stream < N_STREAM; stream++) begin
        if (release_now[stream]) begin
          o_held[stream] <= 1'b0;
        end
      end
      if (i_grid_done_valid) begin
        o_held[i_grid_done.stream]   <= 1'b1;
        o_holder[i_grid_done.stream] <= i_grid_done;
      end
    end
  end

endmodule
