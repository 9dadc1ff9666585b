// Fronthaul symbols, slot binding, PRB masks, claims and the grid reports to the scheduler.
module tba_fh_sym
  import tba_pkg::*;
  import tba_fh_pkg::*;
#(
    parameter int unsigned SEAL_LEAD_CYC = SEAL_LEAD
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  cyc_t                            i_out_time,
    input  logic                            i_flush,
    input  cfg_t                            i_cfg,
    input  logic                            i_sym_valid,
    input  dma_sym_t                        i_sym,
    output logic                            o_sym_ready,
    output logic                            o_desc_res_valid,
    output desc_res_t                       o_desc_res,
    output logic                            o_grid_done_valid,
    output job_id_t                         o_grid_done,
    output logic                            o_grid_err_valid,
    output job_id_t                         o_grid_err,
    input  logic                            i_job_zero_valid,
    // the reason does not matter here, every zero frees the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_zero_t                       i_job_zero,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [N_STREAM-1:0]             i_slot_free,
    output logic [N_STREAM-1:0][MAX_RB-1:0] o_rb_written,
    input  logic                            i_hdr_valid,
    input  fh_hdr_t                         i_hdr,
    output logic                            o_hdr_res_valid,
    output fh_hdr_res_t                     o_hdr_res,
    input  logic                            i_claim_valid,
    input  fh_claim_t                       i_claim,
    output logic                            o_claim_ready,
    output logic                            o_claim_write,
    input  logic                            i_prb_pend,
    output fh_evt_t                         o_evt,
    output logic                            o_busy
);

  localparam int unsigned CHUNK = 10;  // completion test, bits per first-stage AND
  localparam int unsigned N_CHUNK = MAX_RB / CHUNK;
  localparam int unsigned GRANT_GUARD = 2;  // cycles from a grant to its registered pending flag

  // Oldest entry of a carrier's table set in mask, counting from its oldest seq
  function automatic logic [SEQ_W:0] oldest(logic [N_SEQ-1:0] mask, logic [SEQ_W-1:0] base);
    logic [SEQ_W:0] pick;
    pick = '0;
    for (int k = N_SEQ - 1; k >= 0; k--) begin
      if (mask[SEQ_W'(base+SEQ_W'(k))]) pick = {1'b1, SEQ_W'(base + SEQ_W'(k))};
    end
    return pick;
  endfunction

  // INPUT REGISTERS
  logic      [N_STREAM-1:0] slot_free_r;
  logic                     prb_pend_r;
  logic                     zero_valid_r;
  logic                     zero_open_r;  // its symbol was open when the notice came
  job_id_t                  zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r  <= '0;
      prb_pend_r   <= 1'b0;
      zero_valid_r <= 1'b0;
    end else begin
      slot_free_r  <= i_slot_free;
      prb_pend_r   <= i_prb_pend;
      zero_valid_r <= i_job_zero_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    zero_r <= i_job_zero.id;
  end

  // SYMBOL TABLE
  logic    [N_CAR-1:0][N_SEQ-1:0]           close;
  logic    [N_CAR-1:0][N_SEQ-1:0]           open;
  logic    [N_CAR-1:0][N_SEQ-1:0]           arrive;
  logic    [N_CAR-1:0][N_SEQ-1:0]           sealed;
  fh_tag_t [N_CAR-1:0][N_SEQ-1:0]           tag;
  logic    [N_CAR-1:0][N_SEQ-1:0][RB_W-1:0] n_rb;
  logic    [N_CAR-1:0][SEQ_W-1:0]           next_seq;
  logic    [N_CAR-1:0]                      newest_valid;
  fh_tag_t [N_CAR-1:0]                      newest_tag;
  logic                                     flushing;

  tba_fh_sym_tab #(
      .SEAL_LEAD_CYC(SEAL_LEAD_CYC)
  ) u_tab (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_out_time      (i_out_time),
      .i_flush         (i_flush),
      .i_sym_valid     (i_sym_valid),
      .i_sym           (i_sym),
      .o_sym_ready     (o_sym_ready),
      .o_desc_res_valid(o_desc_res_valid),
      .o_desc_res      (o_desc_res),
      .i_close         (close),
      .o_open          (open),
      .o_arrive        (arrive),
      .o_sealed        (sealed),
      .o_tag           (tag),
      .o_n_rb          (n_rb),
      .o_next_seq      (next_seq),
      .o_newest_valid  (newest_valid),
      .o_newest_tag    (newest_tag),
      .o_flushing      (flushing)
  );

  always_ff @(posedge i_clk) begin
    zero_open_r <= open[i_job_zero.id.stream[0]][i_job_zero.id.seq];
  end

  // SLOT STATE
  // A slot is bound (serves seq_r), holds a grid for seq_r until its free,
  // or is unbound. fin_r marks the stream's symbols with a report decided or
  // a job zeroed, so they are never granted or reported again.
  logic [N_STREAM-1:0]                  bound_r;
  logic [N_STREAM-1:0]                  hold_r;
  logic [N_STREAM-1:0][    SEQ_W-1:0]   seq_r;
  logic [N_STREAM-1:0][    N_SEQ-1:0]   fin_r;
  logic [N_STREAM-1:0][   MAX_RB-1:0]   written_r;
  logic [N_STREAM-1:0]                  any_r;  // some RB written
  logic [N_STREAM-1:0]                  rep_r;  // report decided, not yet sent
  logic [N_STREAM-1:0]                  rep_err_r;
  logic [N_STREAM-1:0]                  rep_wait_r;  // seal report, waits for the PRB writes
  logic [N_STREAM-1:0][    SEQ_W-1:0]   rep_seq_r;

  logic [N_STREAM-1:0]                  bound_pre;
  logic [N_STREAM-1:0]                  hold_pre;
  logic [N_STREAM-1:0][    N_SEQ-1:0]   fin_pre;
  logic [N_STREAM-1:0]                  rep_pre;
  logic [N_STREAM-1:0]                  rep_err_pre;
  logic [N_STREAM-1:0]                  rep_wait_pre;
  logic [N_STREAM-1:0][    SEQ_W-1:0]   rep_seq_pre;
  logic [N_STREAM-1:0]                  decided;
  logic [N_STREAM-1:0]                  bound_nxt;
  logic [N_STREAM-1:0]                  hold_nxt;
  logic [N_STREAM-1:0][    SEQ_W-1:0]   seq_nxt;
  logic [N_STREAM-1:0][    N_SEQ-1:0]   fin_nxt;
  logic [N_STREAM-1:0]                  rep_nxt;
  logic [N_STREAM-1:0]                  rep_err_nxt;
  logic [N_STREAM-1:0]                  rep_wait_nxt;
  logic [N_STREAM-1:0][    SEQ_W-1:0]   rep_seq_nxt;
  logic [N_STREAM-1:0]                  cand_valid;
  logic [N_STREAM-1:0][    SEQ_W-1:0]   cand_seq;
  logic [N_STREAM-1:0]                  free_ev;
  logic [N_STREAM-1:0]                  unbind;
  logic [N_STREAM-1:0]                  sent;
  logic [N_STREAM-1:0]                  err_sent;
  logic                                 writes_clear;  // no PRB write pending
  logic [N_STREAM-1:0]                  released;  // seal report free to go

  always_comb begin
    unbind = '0;
    for (int s = 0; s < N_STREAM; s++) begin
      logic             car;
      logic [N_SEQ-1:0] cand_mask;
      logic [N_SEQ-1:0] seal_mask;
      logic [SEQ_W:0]   cand;
      logic [SEQ_W:0]   seal;
      logic             zero_hit;
      logic [SEQ_W-1:0] zero_seq;
      logic             own_seal;
      logic             done;

      car      = s[0];
      own_seal = 1'b0;
      done     = 1'b0;
      zero_hit = zero_valid_r && zero_open_r && (zero_r.stream == STREAM_W'(s));
      zero_seq = zero_r.seq;
      // a symbol is over for the slot once its report is out or its job zeroed
      for (int q = 0; q < N_SEQ; q++) begin
        cand_mask[q] = open[car][q]
            && !(fin_r[s][q] && !(rep_r[s] && (rep_seq_r[s] == SEQ_W'(q))));
        seal_mask[q] = open[car][q] && !fin_r[s][q] && sealed[car][q];
      end
      cand          = oldest(cand_mask, next_seq[car]);
      seal          = oldest(seal_mask, next_seq[car]);
      cand_valid[s] = cand[SEQ_W];
      cand_seq[s]   = cand[SEQ_W-1:0];

      // the IFFT has read the slot, or the job bound to it or holding it turned zero
      free_ev[s] = slot_free_r[s] || (zero_hit && bound_r[s] && (seq_r[s] == zero_seq))
          || (zero_valid_r && (zero_r.stream == STREAM_W'(s)) && hold_r[s] && (seq_r[s] == zero_seq));

      bound_pre[s]    = bound_r[s];
      hold_pre[s]     = hold_r[s];
      seq_nxt[s]      = seq_r[s];
      fin_pre[s]      = fin_r[s];
      rep_pre[s]      = rep_r[s] && !sent[s];
      rep_err_pre[s]  = rep_err_r[s];
      rep_wait_pre[s] = rep_wait_r[s] && !released[s];
      rep_seq_pre[s]  = rep_seq_r[s];
      decided[s]      = 1'b0;

      for (int q = 0; q < N_SEQ; q++) begin
        if (arrive[car][q]) fin_pre[s][q] = 1'b0;
      end

      // SLOT FREE
      // A sealed symbol with nothing written keeps its slot until the grid
      // error goes out, since its job turns zero only then.
      if (free_ev[s] || (err_sent[s] && bound_r[s] && (seq_r[s] == rep_seq_r[s]))) begin
        bound_pre[s] = 1'b0;
        hold_pre[s]  = 1'b0;
      end

      // JOB ZERO: no report for it any more
      if (zero_hit && open[car][zero_seq]) begin
        fin_pre[s][zero_seq] = 1'b1;
      end
      if (zero_hit && rep_r[s] && (rep_seq_r[s] == zero_seq)) begin
        rep_pre[s] = 1'b0;
      end

      // SEAL, THEN COMPLETION
      // One decision per stream at a time, taken when its report slot is empty
      if (!rep_r[s]) begin
        if (seal[SEQ_W] && !(zero_hit && (zero_seq == seal[SEQ_W-1:0]))) begin
          own_seal = bound_r[s] && !free_ev[s] && (seq_r[s] == seal[SEQ_W-1:0]);
          done = own_seal && any_r[s];
          decided[s] = 1'b1;
          fin_pre[s][seal[SEQ_W-1:0]] = 1'b1;
          rep_pre[s]      = 1'b1;
          rep_err_pre[s]  = !done;
          rep_wait_pre[s] = !writes_clear;
          rep_seq_pre[s]  = seal[SEQ_W-1:0];
          if (own_seal && done) begin
            bound_pre[s] = 1'b0;
            hold_pre[s]  = 1'b1;
          end
        end
      end

      // BINDING
      // From the cycle after the slot is free; a zero for the stream waits a
      // cycle so that its symbol is never the one bound.
      if (!bound_r[s] && !hold_r[s] && !slot_free_r[s] && !zero_hit && cand_valid[s]) begin
        bound_pre[s] = 1'b1;
        seq_nxt[s]   = cand_seq[s];
      end

      if (i_flush) begin
        bound_pre[s] = 1'b0;
        hold_pre[s]  = 1'b0;
        fin_pre[s]   = '0;
        rep_pre[s]   = 1'b0;
      end

      unbind[s] = bound_r[s] && !bound_pre[s];
    end
  end

  // a symbol closes once every stream of its carrier is finished with it and
  // its reports are out, so its seq is not taken again before the scheduler
  // has them
  always_comb begin
    for (int c = 0; c < N_CAR; c++) begin
      for (int q = 0; q < N_SEQ; q++) begin
        close[c][q] = open[c][q] && !i_flush;
        for (int a = 0; a < N_ANT; a++) begin
          if (!fin_r[a*N_CAR+c][q]
              || (rep_r[a*N_CAR+c] && (rep_seq_r[a*N_CAR+c] == SEQ_W'(q)))) begin
            close[c][q] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= '0;
      hold_r  <= '0;
      fin_r   <= '0;
      rep_r   <= '0;
    end else begin
      bound_r <= bound_nxt;
      hold_r  <= hold_nxt;
      fin_r   <= fin_nxt;
      rep_r   <= rep_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    seq_r      <= seq_nxt;
    rep_err_r  <= rep_err_nxt;
    rep_wait_r <= rep_wait_nxt;
    rep_seq_r  <= rep_seq_nxt;
  end

  // VERDICT
  logic                verdict_hold;
  logic                vd_valid;
  fh_hdr_res_t         vd_res;
  logic [STREAM_W-1:0] vd_stream;
  logic [   SEQ_W-1:0] vd_seq;
  logic                frame_open_r;

  tba_fh_sym_verdict u_verdict (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_cfg          (i_cfg),
      .i_hold         (verdict_hold),
      .i_hdr_valid    (i_hdr_valid),
      .i_hdr          (i_hdr),
      .o_hdr_res_valid(vd_valid),
      .o_hdr_res      (vd_res),
      .o_stream       (vd_stream),
      .o_seq          (vd_seq),
      .i_open         (open),
      .i_sealed       (sealed),
      .i_tag          (tag),
      .i_n_rb         (n_rb),
      .i_newest_valid (newest_valid),
      .i_newest_tag   (newest_tag),
      .i_bound        (bound_r),
      .i_seq          (seq_r),
      .i_cand_valid   (cand_valid),
      .i_cand_seq     (cand_seq),
      .i_fin          (fin_r),
      .i_unbind       (unbind)
  );

  assign o_hdr_res_valid = vd_valid;
  assign o_hdr_res       = vd_res;

  // OPEN FRAME
  // mask_r is the frame's view of its slot: the written mask when the frame
  // opened with the frame's own grants added, so it is what a commit writes.
  logic                frame_on_time_r;
  logic                frame_live_r;
  logic [STREAM_W-1:0] frame_stream_r;
  logic [   SEQ_W-1:0] frame_seq_r;
  logic [    RB_W-1:0] frame_n_rb_r;
  logic [  MAX_RB-1:0] mask_r;
  logic                granted_r;
  logic                frame_sealed;
  logic                live;

  // A seal, a grid error and a completion show in sealed or fin_r before they
  // unbind the slot, so only a free has to be looked at in this cycle.
  assign frame_sealed = sealed[frame_stream_r[0]][frame_seq_r];
  assign live = frame_open_r && frame_on_time_r && frame_live_r && !frame_sealed
      && !fin_r[frame_stream_r][frame_seq_r] && !free_ev[frame_stream_r];

  // CLAIMS
  // Stage A holds the claim while its mask bit is selected, stage B answers.
  logic      cap_a_r;
  logic      cap_b_r;
  fh_claim_t claim_a_r;
  fh_claim_t claim_b_r;
  logic      dup_r;
  logic      rb_ok_r;
  logic      capture;
  logic      answer;
  logic      match;
  logic      grant;
  logic      dup_evt;
  logic      end_take;
  logic      commit;
  logic      late_evt;
  logic      complete;
  logic [(1<<RB_W)-1:0] mask_pad;  // zero above the last RB

  assign mask_pad = (1 << RB_W)'(mask_r);

  assign capture = i_claim_valid && !cap_a_r && !cap_b_r && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_a_r <= 1'b0;
      cap_b_r <= 1'b0;
    end else if (i_flush) begin
      cap_a_r <= 1'b0;
      cap_b_r <= 1'b0;
    end else begin
      cap_a_r <= capture;
      cap_b_r <= cap_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) claim_a_r <= i_claim;
    if (cap_a_r) begin
      claim_b_r <= claim_a_r;
      dup_r     <= mask_pad[claim_a_r.rb];
      rb_ok_r   <= (claim_a_r.rb < frame_n_rb_r);
    end
  end

  assign answer   = cap_b_r && !i_flush;
  assign match    = (claim_b_r.stream == frame_stream_r);
  assign grant    = answer && (claim_b_r.kind == PRB_ITEM_PRB) && live && match && rb_ok_r && !dup_r;
  assign dup_evt  = answer && (claim_b_r.kind == PRB_ITEM_PRB) && live && match && rb_ok_r && dup_r;
  assign end_take = answer && (claim_b_r.kind == PRB_ITEM_END);
  assign commit   = end_take && claim_b_r.good && live && match;
  assign late_evt = end_take && claim_b_r.good && frame_open_r && frame_on_time_r && !(live && match);

  assign o_claim_ready = answer;
  assign o_claim_write = grant;

  // The next query is captured in the cycle its frame's END is taken, so the
  // verdict's first stage already sees the commit.
  assign verdict_hold = frame_open_r && !end_take;

  // COMPLETION
  // Every RB below the RB count set in the frame's view, one chunk per register.
  // The registers lag mask_r by a cycle. An END is captured no earlier than
  // the cycle after the last PRB's answer, so its commit comes two cycles
  // after that grant's bit is in mask_r.
  logic [N_CHUNK-1:0] chunk_ok_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_CHUNK; j++) begin
      logic ok;
      ok = 1'b1;
      for (int k = 0; k < CHUNK; k++) begin
        ok = ok && (mask_r[j*CHUNK+k] || (RB_W'(j * CHUNK + k) >= frame_n_rb_r));
      end
      chunk_ok_r[j] <= ok;
    end
  end

  assign complete = commit && (&chunk_ok_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r    <= 1'b0;
      frame_on_time_r <= 1'b0;
      frame_live_r    <= 1'b0;
      granted_r       <= 1'b0;
    end else if (i_flush) begin
      frame_open_r <= 1'b0;
      frame_live_r <= 1'b0;
    end else if (vd_valid) begin
      frame_open_r    <= 1'b1;
      frame_on_time_r <= (vd_res.verdict == VERDICT_ON_TIME);
      frame_live_r    <= (vd_res.verdict == VERDICT_ON_TIME) && bound_r[vd_stream]
          && (seq_r[vd_stream] == vd_seq) && !fin_r[vd_stream][vd_seq] && !unbind[vd_stream];
      granted_r       <= 1'b0;
    end else begin
      if (end_take) frame_open_r <= 1'b0;
      if (unbind[frame_stream_r]) frame_live_r <= 1'b0;
      if (grant) granted_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (vd_valid) begin
      frame_stream_r <= vd_stream;
      frame_seq_r    <= vd_seq;
      frame_n_rb_r   <= vd_res.n_rb;
      mask_r         <= written_r[vd_stream];
    end else if (grant) begin
      mask_r[claim_b_r.rb] <= 1'b1;
    end
  end

  // COMPLETION AT THE COMMIT
  // A commit that completes its symbol decides the grid done in the same
  // cycle, so the next verdict sees the slot holding. The stream's report
  // slot is then free, since a slot binds the next symbol only once the
  // previous one's report has gone; were it taken, the seal would still
  // report the grid done. The END is claimed while the beats of the frame's
  // last PRB may still be written, so the report waits for the PRB unit's
  // pending flag as a seal report does.
  always_comb begin
    bound_nxt    = bound_pre;
    hold_nxt     = hold_pre;
    fin_nxt      = fin_pre;
    rep_nxt      = rep_pre;
    rep_err_nxt  = rep_err_pre;
    rep_wait_nxt = rep_wait_pre;
    rep_seq_nxt  = rep_seq_pre;
    for (int s = 0; s < N_STREAM; s++) begin
      if (complete && (frame_stream_r == STREAM_W'(s)) && !rep_r[s] && !decided[s]) begin
        fin_nxt[s][frame_seq_r]  = 1'b1;
        rep_nxt[s]               = 1'b1;
        rep_err_nxt[s]           = 1'b0;
        rep_wait_nxt[s]          = !writes_clear;
        rep_seq_nxt[s]           = frame_seq_r;
        bound_nxt[s]             = 1'b0;
        hold_nxt[s]              = 1'b1;
      end
    end
  end

  // WRITTEN MASKS
  logic [N_STREAM-1:0][MAX_RB-1:0] written_nxt;
  logic [N_STREAM-1:0]             any_nxt;

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      written_nxt[s]  = written_r[s];
      any_nxt[s]      = any_r[s];
      if (free_ev[s] || i_flush) begin
        written_nxt[s] = '0;
        any_nxt[s]     = 1'b0;
      end else if (commit && (frame_stream_r == STREAM_W'(s))) begin
        written_nxt[s] = mask_r;
        any_nxt[s]     = any_r[s] || granted_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      any_r     <= '0;
    end else begin
      written_r <= written_nxt;
      any_r     <= any_nxt;
    end
  end

  assign o_rb_written = written_r;

  // REPORTS
  // One grid done and one grid error per cycle, lowest stream first. Seal
  // reports wait until the PRB unit has no write pending, the guard covering
  // the cycles before it raises its flag after a grant. No PRB of a sealed
  // symbol is granted after that, so one such cycle releases them. Grants go
  // to the open frame's stream only and an END is claimed with no write
  // pending, so a stream with no grant since the last such cycle has nothing
  // in flight. Its report waits SEAL_WAIT cycles at most, so that PRBs of a
  // frame of the other carrier cannot hold it past the grid deadline.
  localparam int unsigned SEAL_WAIT = 4;
  localparam int unsigned AGE_W = $clog2(SEAL_WAIT + 1);

  logic [GRANT_GUARD-1:0]            grant_d_r;
  logic [ N_STREAM-1:0]              inflight_r;
  logic [ N_STREAM-1:0][  AGE_W-1:0] age_r;
  logic [ N_STREAM-1:0]              cancel;
  logic [ N_STREAM-1:0]              done_ready;
  logic [ N_STREAM-1:0]              err_ready;
  logic                              done_pick_valid;
  logic                              err_pick_valid;
  logic [ STREAM_W-1:0]              done_pick;
  logic [ STREAM_W-1:0]              err_pick;

  assign writes_clear = !prb_pend_r && (grant_d_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      for (int s = 0; s < N_STREAM; s++) begin
        if (grant && (frame_stream_r == STREAM_W'(s))) begin
          inflight_r[s] <= 1'b1;
        end else if (writes_clear || i_flush) begin
          inflight_r[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_STREAM; s++) begin
      if (!rep_r[s] || !rep_wait_r[s]) begin
        age_r[s] <= '0;
      end else if (age_r[s] != AGE_W'(SEAL_WAIT)) begin
        age_r[s] <= age_r[s] + 1'b1;
      end
    end
  end

  always_comb begin
    done_pick_valid = 1'b0;
    err_pick_valid  = 1'b0;
    done_pick       = '0;
    err_pick        = '0;
    for (int s = N_STREAM - 1; s >= 0; s--) begin
      cancel[s] = zero_valid_r && (zero_r.stream == STREAM_W'(s)) && (zero_r.seq == rep_seq_r[s]);
      released[s] = !rep_wait_r[s] || writes_clear
          || (!inflight_r[s] && (age_r[s] == AGE_W'(SEAL_WAIT)));
      done_ready[s] = rep_r[s] && !rep_err_r[s] && !cancel[s] && released[s];
      err_ready[s] = rep_r[s] && rep_err_r[s] && !cancel[s] && released[s];
      if (done_ready[s]) begin
        done_pick_valid = 1'b1;
        done_pick       = STREAM_W'(s);
      end
      if (err_ready[s]) begin
        err_pick_valid = 1'b1;
        err_pick       = STREAM_W'(s);
      end
    end
    for (int s = 0; s < N_STREAM; s++) begin
      err_sent[s] = err_pick_valid && (err_pick == STREAM_W'(s));
      sent[s] = (done_pick_valid && (done_pick == STREAM_W'(s))) || err_sent[s];
    end
  end

  logic    done_valid_r;
  logic    err_valid_r;
  job_id_t done_r;
  job_id_t err_r;
  fh_evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_d_r    <= '0;
      done_valid_r <= 1'b0;
      err_valid_r  <= 1'b0;
      evt_r        <= '0;
    end else begin
      grant_d_r                  <= {grant_d_r[GRANT_GUARD-2:0], grant};
      done_valid_r               <= done_pick_valid && !i_flush;
      err_valid_r                <= err_pick_valid && !i_flush;
      evt_r                      <= '0;
      evt_r[FH_CNT_ON_TIME]      <= commit && !i_flush;
      evt_r[FH_CNT_LATE]         <= late_evt && !i_flush;
      evt_r[FH_CNT_DUPLICATE]    <= dup_evt && !i_flush;
      evt_r[FH_CNT_MISSING]      <= err_pick_valid && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    done_r <= '{stream: done_pick, seq: rep_seq_r[done_pick]};
    err_r  <= '{stream: err_pick, seq: rep_seq_r[err_pick]};
  end

  assign o_grid_done_valid = done_valid_r;
  assign o_grid_done       = done_r;
  assign o_grid_err_valid  = err_valid_r;
  assign o_grid_err        = err_r;
  assign o_evt             = evt_r;
  assign o_busy            = flushing || (rep_r != '0) || done_valid_r || err_valid_r;

  // ASSERTIONS
  // The checked terms are built apart from the assertions, so that a proof
  // read with SYNTHESIS defined still finds them.
  logic                grant_legal;
  logic [N_STREAM-1:0] written_rise;
  logic [N_STREAM-1:0] commit_hot;
  logic [N_STREAM-1:0] hold_change;
  logic [N_STREAM-1:0] free_hot;

  always_comb begin
    grant_legal = frame_open_r && bound_r[frame_stream_r] && !unbind[frame_stream_r]
        && (seq_r[frame_stream_r] == frame_seq_r) && !fin_r[frame_stream_r][frame_seq_r]
        && !frame_sealed;
    for (int s = 0; s < N_STREAM; s++) begin
      written_rise[s] = (written_nxt[s] & ~written_r[s]) != '0;
      commit_hot[s]   = commit && (frame_stream_r == STREAM_W'(s));
      hold_change[s]  = hold_r[s] && (written_nxt[s] != written_r[s]);
      free_hot[s]     = free_ev[s] || i_flush;
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    p_no_grant_after_seal : assert (!i_rst_n || !o_claim_write || grant_legal);
    p_written_from_commit : assert (!i_rst_n || ((written_rise & ~commit_hot) == '0));
    p_mask_stable : assert (!i_rst_n || ((hold_change & ~free_hot) == '0));
  end
`else
`ifndef SYNTHESIS
  // one report per stream and symbol, until the seq comes back with a new symbol
  logic [N_STREAM-1:0][N_SEQ-1:0] reported_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reported_r <= '0;
    end else begin
      for (int s = 0; s < N_STREAM; s++) begin
        for (int q = 0; q < N_SEQ; q++) begin
          if (arrive[s%N_CAR][q]) reported_r[s][q] <= 1'b0;
        end
      end
      if (done_valid_r) reported_r[done_r.stream][done_r.seq] <= 1'b1;
      if (err_valid_r) reported_r[err_r.stream][err_r.seq] <= 1'b1;
    end
  end

  a_no_grant_after_seal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_write |-> grant_legal)
  else $error("tba_fh_sym: PRB granted after its symbol's seal, grid done or grid error");

  a_written_from_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (written_rise & ~commit_hot) == '0)
  else $error("tba_fh_sym: written bit set without the commit of a good END");

  a_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_change & ~free_hot) == '0)
  else $error("tba_fh_sym: written mask changed between grid done and slot free");

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_grid_done_valid |-> !reported_r[o_grid_done.stream][o_grid_done.seq])
  else $error("tba_fh_sym: second report for job %0d", o_grid_done);

  a_one_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_grid_err_valid |-> !reported_r[o_grid_err.stream][o_grid_err.seq] &&
                   !(o_grid_done_valid && (o_grid_done == o_grid_err)))
  else $error("tba_fh_sym: second report for job %0d", o_grid_err);

  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_claim_valid && !o_claim_ready && !i_flush) |=> i_flush || (i_claim_valid && $stable(
      i_claim
  )))
  else $error("tba_fh_sym: claim changed before it was answered");

  a_claim_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_ready |-> i_claim_valid)
  else $error("tba_fh_sym: claim answered with no claim on the port");

  a_claim_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_claim_write |-> o_claim_ready && (i_claim.kind == PRB_ITEM_PRB))
  else $error("tba_fh_sym: write leave without a PRB claim");

  a_claim_of_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_claim_ready |-> frame_open_r && match)
  else $error("tba_fh_sym: claim of stream %0d with no open frame of it", claim_b_r.stream);

  a_bound_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bound_r & hold_r) == '0)
  else $error("tba_fh_sym: slot bound and holding a grid at once");
`endif
`endif

endmodule
