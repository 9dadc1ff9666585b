// Hand-off of finished and zero jobs to tba_cpw in stream order, and page return after a flush.
module tba_sched_handoff
  import tba_pkg::*;
#(
    parameter int unsigned N_JOB = N_STREAM * N_SEQ,
    parameter int unsigned JOB_W = STREAM_W + SEQ_W,
    parameter int unsigned N_SYM = N_CAR * N_SEQ
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    // job table view
    input  logic       [ N_JOB-1:0]       i_hand_ok,       // done or zero, ready to go
    input  logic       [ N_JOB-1:0]       i_zero,
    input  logic       [ N_JOB-1:0]       i_ret_req,       // pages to give back
    // symbol fields
    input  cyc_t       [ N_SYM-1:0]       i_t_start,
    input  logic       [ N_SYM-1:0][ 9:0] i_cp_len,
    input  logic       [ N_SYM-1:0][11:0] i_gate_len,
    input  logic       [ N_SYM-1:0]       i_last_tx,
    input  logic       [ N_SYM-1:0][ 6:0] i_win_len,
    // page table write at job start
    input  logic                          i_pages_we,
    input  job_id_t                       i_pages_job,
    input  page_list_t                    i_pages,
    // tba_cpw
    output logic                          o_play_valid,
    output play_t                         o_play,
    input  logic                          i_play_ready,
    // outcome
    output logic                          o_handed,
    output job_id_t                       o_handed_job,
    output logic                          o_returned,
    output job_id_t                       o_returned_job,
    // page return to the allocator
    output logic                          o_ret_valid,
    output logic       [PAGE_W-1:0]       o_ret_page,
    input  logic                          i_ret_ready,
    output logic                          o_busy
);

  localparam int unsigned PAGE_IDX_W = $clog2(PAGES_PER_SYM);

  // PAGE TABLE
  logic                   tab_re;
  logic       [JOB_W-1:0] tab_raddr;
  page_list_t             tab_rdata;

  tba_ram_2p #(
      .DEPTH(N_JOB),
      .WIDTH($bits(page_list_t))
  ) u_page_table (
      .i_clk  (i_clk),
      .i_we   (i_pages_we),
      .i_waddr(i_pages_job),
      .i_wdata(i_pages),
      .i_re   (tab_re),
      .i_raddr(tab_raddr),
      .o_rdata(tab_rdata)
  );

  // STREAM HEADS
  logic [N_STREAM-1:0][SEQ_W-1:0] next_seq_r;
  logic [N_STREAM-1:0]            head_ok;
  logic                           pick_valid;
  logic [STREAM_W-1:0]            pick_stream;

  always_comb begin
    pick_valid  = 1'b0;
    pick_stream = '0;
    for (int stream = N_STREAM - 1; stream >= 0; stream--) begin
      head_ok[stream] = i_hand_ok[{STREAM_W'(stream), next_seq_r[stream]}];
      if (head_ok[stream]) begin
        pick_valid  = 1'b1;
        pick_stream = STREAM_W'(stream);
      end
    end
  end

  // HAND-OFF PIPELINE
  logic    fetch_r;
  job_id_t fetch_job_r;
  logic    play_valid_r;
  play_t   play_r;
  logic    start_pick;
  logic    accept;

  logic [$clog2(N_SYM)-1:0] fetch_sym;
  assign fetch_sym = {fetch_job_r.stream[0], fetch_job_r.seq};

  assign start_pick = pick_valid && !fetch_r && !play_valid_r && !i_flush;
  assign accept = o_play_valid && i_play_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r      <= 1'b0;
      play_valid_r <= 1'b0;
      next_seq_r   <= '0;
    end else begin
      fetch_r <= start_pick;
      if (i_flush) begin
        // Dropped in the flush cycle, when tba_cpw flushes too
        fetch_r      <= 1'b0;
        play_valid_r <= 1'b0;
      end else if (fetch_r) begin
        play_valid_r <= 1'b1;
      end else if (accept) begin
        play_valid_r <= 1'b0;
      end
      if (i_flush) begin
        next_seq_r <= '0;
      end else if (accept) begin
        next_seq_r[play_r.id.stream] <= next_seq_r[play_r.id.stream] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_pick) begin
      fetch_job_r.stream <= pick_stream;
      fetch_job_r.seq    <= next_seq_r[pick_stream];
    end
    if (fetch_r) begin
      play_r.id       <= fetch_job_r;
      play_r.t_start  <= i_t_start[fetch_sym];
      play_r.cp_len   <= i_cp_len[fetch_sym];
      play_r.gate_len <= i_gate_len[fetch_sym];
      play_r.last_tx  <= i_last_tx[fetch_sym];
      play_r.win_len  <= i_win_len[fetch_sym];
      play_r.zero     <= i_zero[fetch_job_r];
      play_r.pages    <= i_zero[fetch_job_r] ? '0 : tab_rdata;
    end
  end

  // A play still held in the flush cycle is withdrawn there. Once tba_cpw has
  // flushed its queue it would take the play as one of the new lock.
  assign o_play_valid = play_valid_r && !i_flush;
  assign o_play = play_r;
  assign o_handed = accept;
  assign o_handed_job = play_r.id;

  // PAGE RETURN
  typedef enum logic [1:0] {
    RET_IDLE,
    RET_LOAD,
    RET_PUSH
  } ret_state_e;

  ret_state_e                  ret_state_r;
  job_id_t                     ret_job_r;
  page_list_t                  ret_pages_r;
  logic       [PAGE_IDX_W-1:0] ret_idx_r;
  logic                        ret_pick_valid;
  logic       [     JOB_W-1:0] ret_pick;
  logic                        ret_start;
  logic                        ret_last;

  always_comb begin
    ret_pick_valid = 1'b0;
    ret_pick       = '0;
    for (int job = N_JOB - 1; job >= 0; job--) begin
      if (i_ret_req[job]) begin
        ret_pick_valid = 1'b1;
        ret_pick       = JOB_W'(job);
      end
    end
  end

  // The hand-off has the page table read port first
  assign ret_start = (ret_state_r == RET_IDLE) && ret_pick_valid && !start_pick;
  assign ret_last = (ret_state_r == RET_PUSH) && i_ret_ready
      && (32'(ret_idx_r) == PAGES_PER_SYM - 1);

  assign tab_re = start_pick || ret_start;
  assign tab_raddr = start_pick ? {pick_stream, next_seq_r[pick_stream]} : ret_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_state_r <= RET_IDLE;
    end else begin
      unique case (ret_state_r)
        RET_IDLE: begin
          if (ret_start) begin
            ret_state_r <= RET_LOAD;
          end
        end
        RET_LOAD: begin
          ret_state_r <= RET_PUSH;
        end
        RET_PUSH: begin
          if (ret_last) begin
            ret_state_r <= RET_IDLE;
          end
        end
        default: ret_state_r <= RET_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_start) begin
      ret_job_r <= ret_pick;
    end
    if (ret_state_r == RET_LOAD) begin
      ret_pages_r <= tab_rdata;
      ret_idx_r   <= '0;
    end else if ((ret_state_r == RET_PUSH) && i_ret_ready) begin
      ret_idx_r <= ret_idx_r + 1'b1;
    end
  end

  assign o_ret_valid = (ret_state_r == RET_PUSH);
  assign o_ret_page = ret_pages_r[ret_idx_r];
  assign o_returned = ret_last;
  assign o_returned_job = ret_job_r;

  assign o_busy = fetch_r || play_valid_r || (ret_state_r != RET_IDLE);

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_play_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_play_valid && !i_play_ready) |=> (i_flush || (o_play_valid && $stable(
      o_play
  ))))
  else $error("tba_sched_handoff: play changed before it was taken");

  a_play_zero_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_play_valid && o_play.zero) |-> (o_play.pages == '0))
  else $error("tba_sched_handoff: zero play with pages");
`endif
`endif

endmodule
