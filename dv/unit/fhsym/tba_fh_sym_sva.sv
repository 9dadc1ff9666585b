// Grant and commit checker of the fronthaul symbol unit, from its ports alone.
module tba_fh_sym_sva
  import tba_pkg::*;
  import tba_fh_pkg::*;
#(
    parameter int unsigned SEAL_LEAD_CYC = SEAL_LEAD
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input cyc_t                                   i_out_time,
    input logic                                   i_flush,
    input logic                                   i_sym_valid,
    input dma_sym_t                               i_sym,
    input logic                                   i_sym_ready,
    input logic                                   i_grid_done_valid,
    input job_id_t                                i_grid_done,
    input logic                                   i_grid_err_valid,
    input job_id_t                                i_grid_err,
    input logic                                   i_job_zero_valid,
    input job_zero_t                              i_job_zero,
    input logic        [N_STREAM-1:0]             i_slot_free,
    input logic        [N_STREAM-1:0][MAX_RB-1:0] i_rb_written,
    input logic                                   i_hdr_valid,
    input fh_hdr_t                                i_hdr,
    input logic                                   i_hdr_res_valid,
    input fh_hdr_res_t                            i_hdr_res,
    input logic                                   i_claim_valid,
    input fh_claim_t                              i_claim,
    input logic                                   i_claim_ready,
    input logic                                   i_claim_write
);

  typedef logic [SEQ_W-1:0] seq_t;

  function automatic fh_tag_t tag_of(dma_sym_t sym);
    fh_tag_t tag;
    tag.frame_id = sym.sfn[FRAME_ID_W-1:0];
    tag.subframe = sym.subframe;
    tag.symbol   = SYMBOL_ID_W'(sym.symbol);
    return tag;
  endfunction

  // SYMBOLS
  // A symbol is open from its request to the last grid report or zero
  // notice of its carrier's streams, and over for a stream from its report
  // or zero. A zero notice counts for a symbol open when the notice comes.
  // A request taken in a flush cycle or the next one is dropped. A slot
  // holds a grid from its grid done to its free, the zero of that job or a
  // flush.
  logic                              flush_d;
  logic                              sym_take;
  logic    [   N_CAR-1:0][N_SEQ-1:0] sym_open;
  fh_tag_t [   N_CAR-1:0][N_SEQ-1:0] sym_tag;
  cyc_t    [   N_CAR-1:0][N_SEQ-1:0] sym_seal;
  int                                sym_age  [N_CAR] [N_SEQ];
  int                                arrivals [N_CAR];
  logic    [N_STREAM-1:0][N_SEQ-1:0] fin;
  logic    [N_STREAM-1:0]            held;
  seq_t    [N_STREAM-1:0]            held_seq;

  assign sym_take = i_sym_valid && i_sym_ready && !i_flush && !flush_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      flush_d  <= i_flush;
      sym_open <= '0;
      fin      <= '0;
      held     <= '0;
      arrivals <= '{default: 0};
    end else begin
      flush_d <= 1'b0;
      if (sym_take) begin
        sym_open[i_sym.car][i_sym.seq] <= 1'b1;
        sym_tag[i_sym.car][i_sym.seq]  <= tag_of(i_sym);
        sym_seal[i_sym.car][i_sym.seq] <= i_sym.t_start - cyc_t'(SEAL_LEAD_CYC);
        sym_age[i_sym.car][i_sym.seq]  <= arrivals[i_sym.car];
        arrivals[i_sym.car]            <= arrivals[i_sym.car] + 1;
        for (int a = 0; a < N_ANT; a++) fin[a*N_CAR+i_sym.car][i_sym.seq] <= 1'b0;
      end
      if (i_grid_done_valid) begin
        fin[i_grid_done.stream][i_grid_done.seq] <= 1'b1;
        held[i_grid_done.stream]                 <= 1'b1;
        held_seq[i_grid_done.stream]             <= i_grid_done.seq;
      end
      if (i_grid_err_valid) fin[i_grid_err.stream][i_grid_err.seq] <= 1'b1;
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
    end
  end

  // The bound symbol of each stream: none while its slot holds a grid, else
  // the oldest open symbol of its carrier that is not over for the stream
  logic [N_STREAM-1:0] bound;
  seq_t [N_STREAM-1:0] bound_seq;

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      int age;
      bound[s]     = 1'b0;
      bound_seq[s] = '0;
      age          = 0;
      for (int q = 0; q < N_SEQ; q++) begin
        if (sym_open[s%N_CAR][q] && !fin[s][q] && (!bound[s] || (sym_age[s%N_CAR][q] < age))) begin
          bound[s]     = 1'b1;
          bound_seq[s] = SEQ_W'(q);
          age          = sym_age[s%N_CAR][q];
        end
      end
      if (held[s]) bound[s] = 1'b0;
    end
  end

  // FRAME
  // Open from its verdict to its END or a flush, with the RBs granted to it
  logic                   frame_open;
  logic                   frame_on_time;
  logic    [STREAM_W-1:0] frame_stream;
  fh_tag_t                frame_tag;
  logic    [  MAX_RB-1:0] granted;
  fh_hdr_t                query;
  logic                   end_take;
  logic                   bound_tag_ok;
  logic                   unsealed;

  assign end_take = i_claim_ready && (i_claim.kind == PRB_ITEM_END);

  always_comb begin
    logic car;
    seq_t q;
    car = frame_stream[0];
    q = bound_seq[frame_stream];
    bound_tag_ok = frame_open && frame_on_time && bound[frame_stream]
        && (sym_tag[car][q] == frame_tag);
    unsealed = time_before(i_out_time, sym_seal[car][q]);
  end

  always_ff @(posedge i_clk) begin
    query <= i_hdr;
    if (!i_rst_n || i_flush) begin
      frame_open <= 1'b0;
    end else if (i_hdr_res_valid) begin
      frame_open    <= 1'b1;
      frame_on_time <= (i_hdr_res.verdict == VERDICT_ON_TIME);
      frame_stream  <= i_hdr_valid ? i_hdr.stream : query.stream;
      frame_tag     <= i_hdr_valid ? i_hdr.tag : query.tag;
      granted       <= '0;
    end else begin
      if (end_take) frame_open <= 1'b0;
      if (i_claim_write) granted[i_claim.rb] <= 1'b1;
    end
  end

  // COMMITS
  // A written bit rises only in the cycle after a good END, for an RB granted
  // to that frame, taken while its symbol was still bound to the slot
  logic [N_STREAM-1:0][MAX_RB-1:0] commit_mask;
  logic [N_STREAM-1:0][MAX_RB-1:0] written_d;
  logic [N_STREAM-1:0]             stray;

  always_ff @(posedge i_clk) begin
    written_d   <= i_rb_written;
    commit_mask <= '0;
    if (i_rst_n && end_take && i_claim.good && bound_tag_ok && unsealed && !i_flush) begin
      commit_mask[frame_stream] <= granted;
    end
  end

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      stray[s] = ((i_rb_written[s] & ~written_d[s] & ~commit_mask[s]) != '0);
    end
  end

  // ASSERTIONS
  a_grant_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_write |-> bound_tag_ok)
  else
    $error(
        "tba_fh_sym: PRB %0d granted to stream %0d, not bound to the frame's tag",
        $sampled(
            i_claim.rb
        ),
        $sampled(
            frame_stream
        )
    );

  a_grant_unsealed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_write |-> unsealed)
  else
    $error(
        "tba_fh_sym: PRB %0d of stream %0d granted after its symbol's seal",
        $sampled(
            i_claim.rb
        ),
        $sampled(
            frame_stream
        )
    );

  a_written_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> (stray == '0))
  else $error("tba_fh_sym: written bits %b set without the commit of a good END", $sampled(stray));

endmodule
