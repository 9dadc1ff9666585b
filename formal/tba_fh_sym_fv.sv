// Formal harness of the fronthaul symbol unit with a short seal lead and contract-bound neighbours.
module tba_fh_sym_fv
  import tba_pkg::*;
  import tba_fh_pkg::*;
(
    input logic                     i_clk,
    input cyc_t                     i_out_time,
    input logic                     i_flush,
    input cfg_t                     i_cfg,
    input logic                     i_sym_valid,
    input dma_sym_t                 i_sym,
    input logic                     i_job_zero_valid,
    input job_zero_t                i_job_zero,
    input logic      [N_STREAM-1:0] i_slot_free,
    input logic                     i_hdr_valid,
    input fh_hdr_t                  i_hdr,
    input logic                     i_claim_valid,
    input fh_claim_t                i_claim,
    input logic                     i_prb_pend
);

  // A request comes 1 to SYM_SPAN cycles before its seal, so seals fall
  // early in the run
  localparam int unsigned SEAL_LEAD_FV = 4;
  localparam int unsigned SYM_SPAN = 12;

  typedef logic [SEQ_W-1:0] seq_t;

  function automatic fh_tag_t tag_of(dma_sym_t sym);
    fh_tag_t tag;
    tag.frame_id = sym.sfn[FRAME_ID_W-1:0];
    tag.subframe = sym.subframe;
    tag.symbol   = SYMBOL_ID_W'(sym.symbol);
    return tag;
  endfunction

  logic                                   rst_n = 1'b0;
  cyc_t                                   last_time;
  logic                                   sym_ready;
  logic                                   desc_res_valid;
  desc_res_t                              desc_res;
  logic                                   done_valid;
  job_id_t                                done;
  logic                                   err_valid;
  job_id_t                                err;
  logic        [N_STREAM-1:0][MAX_RB-1:0] rb_written;
  logic                                   hdr_res_valid;
  fh_hdr_res_t                            hdr_res;
  logic                                   claim_ready;
  logic                                   claim_write;
  fh_evt_t                                evt;
  logic                                   busy;

  always_ff @(posedge i_clk) begin
    rst_n     <= 1'b1;
    last_time <= i_out_time;
  end

  tba_fh_sym #(
      .SEAL_LEAD_CYC(SEAL_LEAD_FV)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_out_time       (i_out_time),
      .i_flush          (i_flush),
      .i_cfg            (i_cfg),
      .i_sym_valid      (i_sym_valid),
      .i_sym            (i_sym),
      .o_sym_ready      (sym_ready),
      .o_desc_res_valid (desc_res_valid),
      .o_desc_res       (desc_res),
      .o_grid_done_valid(done_valid),
      .o_grid_done      (done),
      .o_grid_err_valid (err_valid),
      .o_grid_err       (err),
      .i_job_zero_valid (i_job_zero_valid),
      .i_job_zero       (i_job_zero),
      .i_slot_free      (i_slot_free),
      .o_rb_written     (rb_written),
      .i_hdr_valid      (i_hdr_valid),
      .i_hdr            (i_hdr),
      .o_hdr_res_valid  (hdr_res_valid),
      .o_hdr_res        (hdr_res),
      .i_claim_valid    (i_claim_valid),
      .i_claim          (i_claim),
      .o_claim_ready    (claim_ready),
      .o_claim_write    (claim_write),
      .i_prb_pend       (i_prb_pend),
      .o_evt            (evt),
      .o_busy           (busy)
  );

  // SYMBOLS AS THE PORTS SHOW THEM
  // A symbol is open from its request to the last grid report or zero
  // notice of its carrier's streams. A zero notice counts for a symbol open
  // when the notice comes. A request taken in a flush cycle or the cycle
  // after it was made before the flush and is dropped. A slot holds a grid
  // from its grid done to its free, the zero of that job or a flush.
  logic                              flush_d;
  logic                              discard;
  logic                              sym_take;
  logic    [   N_CAR-1:0][N_SEQ-1:0] sym_open;
  fh_tag_t [   N_CAR-1:0][N_SEQ-1:0] sym_tag;
  cyc_t    [   N_CAR-1:0][N_SEQ-1:0] sym_seal;
  logic    [N_STREAM-1:0][N_SEQ-1:0] fin;
  seq_t    [   N_CAR-1:0]            next_seq;
  logic    [   N_CAR-1:0]            last_valid;
  cyc_t    [   N_CAR-1:0]            last_start;
  logic    [N_STREAM-1:0]            held;
  seq_t    [N_STREAM-1:0]            held_seq;

  assign discard  = i_flush || flush_d;
  assign sym_take = rst_n && i_sym_valid && sym_ready && !discard;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      flush_d    <= 1'b0;
      sym_open   <= '0;
      fin        <= '0;
      next_seq   <= '0;
      last_valid <= '0;
      held       <= '0;
    end else begin
      flush_d <= i_flush;
      if (sym_take) begin
        sym_open[i_sym.car][i_sym.seq] <= 1'b1;
        sym_tag[i_sym.car][i_sym.seq]  <= tag_of(i_sym);
        sym_seal[i_sym.car][i_sym.seq] <= i_sym.t_start - cyc_t'(SEAL_LEAD_FV);
        for (int a = 0; a < N_ANT; a++) fin[a*N_CAR+i_sym.car][i_sym.seq] <= 1'b0;
        next_seq[i_sym.car]   <= i_sym.seq + 1'b1;
        last_valid[i_sym.car] <= 1'b1;
        last_start[i_sym.car] <= i_sym.t_start;
      end
      if (done_valid) begin
        fin[done.stream][done.seq] <= 1'b1;
        held[done.stream]          <= 1'b1;
        held_seq[done.stream]      <= done.seq;
      end
      if (err_valid) fin[err.stream][err.seq] <= 1'b1;
      if (i_job_zero_valid && sym_open[i_job_zero.id.stream[0]][i_job_zero.id.seq]) begin
        fin[i_job_zero.id.stream][i_job_zero.id.seq] <= 1'b1;
      end
      for (int s = 0; s < N_STREAM; s++) begin
        if (i_slot_free[s]
            || (i_job_zero_valid && (i_job_zero.id.stream == STREAM_W'(s))
                && (i_job_zero.id.seq == held_seq[s]))) begin
          held[s] <= 1'b0;
        end
      end
      for (int c = 0; c < N_CAR; c++) begin
        for (int q = 0; q < N_SEQ; q++) begin
          logic all_fin;
          all_fin = 1'b1;
          for (int a = 0; a < N_ANT; a++) begin
            if (!fin[a*N_CAR+c][q]) all_fin = 1'b0;
          end
          if (all_fin && !(sym_take && (i_sym.car == c) && (i_sym.seq == SEQ_W'(q)))) begin
            sym_open[c][q] <= 1'b0;
          end
        end
      end
      if (i_flush) begin
        sym_open   <= '0;
        fin        <= '0;
        next_seq   <= '0;
        last_valid <= '0;
        held       <= '0;
      end
    end
  end

  // The bound symbol of each stream: none while the slot holds a grid, else
  // the oldest open symbol of its carrier with no report or zero for the
  // stream
  logic [N_STREAM-1:0] bound;
  seq_t [N_STREAM-1:0] bound_seq;

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      bound[s]     = 1'b0;
      bound_seq[s] = '0;
      for (int k = N_SEQ - 1; k >= 0; k--) begin
        seq_t q;
        q = next_seq[s%N_CAR] + SEQ_W'(k);
        if (sym_open[s%N_CAR][q] && !fin[s][q]) begin
          bound[s]     = !held[s];
          bound_seq[s] = q;
        end
      end
    end
  end

  // FRAME AS THE PORTS SHOW IT
  logic                   frame_open;
  logic                   frame_on_time;
  logic    [STREAM_W-1:0] frame_stream;
  fh_tag_t                frame_tag;
  logic    [    RB_W-1:0] frame_n_rb;
  logic                   query_wait;
  fh_hdr_t                query;
  logic                   end_take;

  assign end_take = claim_ready && (i_claim.kind == PRB_ITEM_END);

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_flush) begin
      frame_open <= 1'b0;
      query_wait <= 1'b0;
    end else begin
      if (hdr_res_valid) begin
        frame_open    <= 1'b1;
        frame_on_time <= (hdr_res.verdict == VERDICT_ON_TIME);
        frame_stream  <= query.stream;
        frame_tag     <= query.tag;
        frame_n_rb    <= hdr_res.n_rb;
      end else if (end_take) begin
        frame_open <= 1'b0;
      end
      query_wait <= i_hdr_valid && !hdr_res_valid;
      query      <= i_hdr;
    end
  end

  // ENVIRONMENT
  // Output time counts up by one. The scheduler requests the next position
  // of a carrier, holds a request until it is taken, and asks for symbols in
  // start order with tags that differ from its open ones. The grid store
  // frees only a slot that holds a grid. The parser holds a query until its
  // answer and drops it only with a flush. The PRB unit holds a claim until
  // it is answered, sends claims only for the open frame, PRB claims only of
  // an on-time frame below its RB count, and its END at any time after the
  // frame's last PRB claim, also with PRB writes pending. Every other input
  // is free.
  logic      sym_wait;
  dma_sym_t  sym_last;
  logic      claim_wait;
  fh_claim_t claim_last;

  always_ff @(posedge i_clk) begin
    sym_wait   <= rst_n && i_sym_valid && !sym_ready;
    sym_last   <= i_sym;
    claim_wait <= rst_n && i_claim_valid && !claim_ready && !i_flush;
    claim_last <= i_claim;
  end

  always_comb begin
    if (rst_n) begin
      assume (i_out_time == last_time + 1'b1);

      if (sym_wait) assume (i_sym_valid && (i_sym == sym_last));
      if (i_sym_valid && !sym_wait) begin
        assume (i_sym.seq == next_seq[i_sym.car]);
        assume ((i_sym.t_start - i_out_time > cyc_t'(SEAL_LEAD_FV)) &&
                (i_sym.t_start - i_out_time <= cyc_t'(SEAL_LEAD_FV + SYM_SPAN)));
        if (last_valid[i_sym.car]) assume (time_before(last_start[i_sym.car], i_sym.t_start));
        for (int q = 0; q < N_SEQ; q++) begin
          if (sym_open[i_sym.car][q]) assume (tag_of(i_sym) != sym_tag[i_sym.car][q]);
        end
      end

      for (int s = 0; s < N_STREAM; s++) begin
        if (i_slot_free[s]) assume (held[s]);
      end

      if (query_wait && !i_flush) assume (i_hdr_valid && (i_hdr == query));

      if (claim_wait) assume (i_claim_valid && (i_claim == claim_last));
      if (i_claim_valid) begin
        assume (frame_open && (i_claim.stream == frame_stream));
        if (i_claim.kind == PRB_ITEM_PRB) begin
          assume (frame_on_time && (i_claim.rb < frame_n_rb));
        end else begin
          if (i_claim.good) assume (frame_on_time);
        end
      end
    end
  end

  // GRANTS
  // A grant goes only to the frame's own tag in the slot bound to it, before
  // the seal of that symbol.
  logic bound_tag_ok;
  logic unsealed;
  cyc_t frame_seal;

  always_comb begin
    logic car;
    seq_t q;
    car          = frame_stream[0];
    q            = bound_seq[frame_stream];
    bound_tag_ok = frame_on_time && bound[frame_stream] && (sym_tag[car][q] == frame_tag);
    frame_seal   = sym_seal[car][q];
    unsealed     = time_before(i_out_time, frame_seal);
  end

  // COMMITS OF ONE RB
  // The watched RB of the watched stream is any one, fixed for the run. Its
  // written bit may rise only in the cycle after a good END of the frame
  // that was granted it, taken while the frame's symbol was bound and open.
  logic [STREAM_W-1:0] watch_stream;
  logic [    RB_W-1:0] watch_rb;
  logic                watch_granted;
  logic                watch_commit;
  logic                watch_written;

  always_comb begin
    assume (watch_rb < RB_W'(MAX_RB));
  end

  always_ff @(posedge i_clk) begin
    watch_stream <= watch_stream;
    watch_rb     <= watch_rb;
    if (!rst_n || i_flush || hdr_res_valid) begin
      watch_granted <= 1'b0;
    end else if (claim_write && (i_claim.stream == watch_stream) && (i_claim.rb == watch_rb)) begin
      watch_granted <= 1'b1;
    end else if (end_take) begin
      watch_granted <= 1'b0;
    end
    watch_commit <= rst_n && end_take && i_claim.good && (frame_stream == watch_stream)
        && watch_granted && bound_tag_ok && unsealed && !i_flush;
    watch_written <= rb_written[watch_stream][watch_rb];
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (claim_write) begin
        p_grant_bound : assert (bound_tag_ok);
        p_grant_unsealed : assert (unsealed);
      end
      p_written_good :
      assert (!(rb_written[watch_stream][watch_rb] && !watch_written) || watch_commit);
    end
  end

  // REACHABILITY
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      c_grant : cover (claim_write);
      c_commit : cover (rb_written[watch_stream][watch_rb] && !watch_written);
      c_done : cover (done_valid);
      c_err : cover (err_valid);
      c_seal_grant : cover (claim_write && (i_out_time == frame_seal - 1'b1));
    end
  end

endmodule
