// Descriptor ring engine of one carrier: prefetch, deadline capture, matching and retirement.
module tba_dma_ring
  import tba_pkg::*;
  import tba_dma_pkg::*;
#(
    parameter int unsigned CAR = 0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input cyc_t        i_out_time,
    input logic [31:0] i_lead,      // GRID_LEAD + DESC_LEAD

    // ring control
    input  ring_cfg_t                    i_cfg,
    input  logic                         i_en,
    input  logic                         i_abort,
    input  logic                         i_flush,
    input  logic                         i_hold,      // flush drain: restarts wait
    input  logic        [RING_IDX_W-1:0] i_tail,
    input  logic                         i_tail_wr,
    output logic        [RING_IDX_W-1:0] o_head,
    output ring_state_e                  o_state,

    // symbols and results
    input  logic      i_sym_valid,
    input  dma_sym_t  i_sym,
    output logic      o_sym_space,
    output logic      o_res_valid,
    output desc_res_t o_res,
    input  logic      i_res_ack,
    output logic      o_evt_late,
    output logic      o_evt_invalid,
    output logic      o_evt_missing,
    output logic      o_evt_bus_err,

    // descriptor reads
    output logic                  o_dreq_valid,
    output logic [AXI_ADDR_W-1:0] o_dreq_addr,
    output logic [   ENTRY_W-1:0] o_dreq_entry,
    input  logic                  i_dreq_ack,
    input  logic                  i_dd_valid,
    input  logic [   ENTRY_W-1:0] i_dd_entry,
    input  logic [           1:0] i_dd_beat,
    // reserved descriptor bytes and the status word are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_DATA_W-1:0] i_dd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_dd_err,
    input  logic                  i_dd_last,

    // matched descriptors toward the grid fetch engine
    output logic  [N_ENTRY-1:0]            o_e_match,
    output logic  [N_ENTRY-1:0][N_ANT-1:0] o_e_wait,
    output cyc_t  [N_ENTRY-1:0]            o_e_time,
    output logic  [N_ENTRY-1:0][SEQ_W-1:0] o_e_seq,
    output desc_t [N_ENTRY-1:0]            o_e_desc,
    output logic  [ENTRY_W-1:0]            o_old,
    output logic                           o_drop,

    input logic                                 i_start_valid,
    input logic      [ENTRY_W-1:0]              i_start_entry,
    input logic      [        1:0]              i_start_ant,
    input logic      [  N_ANT-1:0]              i_end,
    input logic      [  N_ANT-1:0]              i_end_ok,
    input logic      [  N_ANT-1:0]              i_end_err,
    input logic      [  N_ANT-1:0][ENTRY_W-1:0] i_end_entry,
    input logic                                 i_zero_valid,
    input job_zero_t                            i_zero,

    // status writes
    output logic                  o_wreq_valid,
    output logic [AXI_ADDR_W-1:0] o_wreq_addr,
    output logic [          31:0] o_wreq_data,
    output logic [   ENTRY_W-1:0] o_wreq_entry,
    input  logic                  i_wreq_ack,
    input  logic                  i_wdone,
    input  logic [   ENTRY_W-1:0] i_wdone_entry,

    output logic o_busy
);

  typedef enum logic [2:0] {
    E_FREE   = 3'd0,
    E_REQ    = 3'd1,
    E_READ   = 3'd2,
    E_HELD   = 3'd3,
    E_MATCH  = 3'd4,
    E_STAT   = 3'd5,
    E_WRITE  = 3'd6,
    E_RETIRE = 3'd7
  } entry_state_e;

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_LATE,
    ACT_INVALID,
    ACT_BUS_ERR,
    ACT_MATCH
  } desc_act_e;

  // RING STATE
  ring_state_e                  state_r;
  logic                         en_r;
  logic                         restart_pend_r;
  logic        [RING_IDX_W-1:0] head_idx_r;
  logic        [     POS_W-1:0] head_n_r;
  logic        [RING_IDX_W-1:0] fetch_idx_r;
  logic        [     POS_W-1:0] fetch_n_r;
  logic        [RING_IDX_W-1:0] tail_idx_r;
  logic        [     POS_W-1:0] tail_n_r;
  logic                         kill;
  logic                         restart;
  logic                         drained;

  // Abort, flush and a dropped enable all stop a running ring.
  assign kill = (state_r == RING_RUNNING) && (i_abort || i_flush || !i_en);
  assign restart = (state_r == RING_IDLE) && i_en && (!en_r || restart_pend_r) && !i_abort &&
                   !i_flush && !i_hold;

  // ENTRIES
  entry_state_e [N_ENTRY-1:0]              e_state_r;
  logic         [N_ENTRY-1:0]              e_drop_r;
  logic         [N_ENTRY-1:0]              e_nohead_r;
  logic         [N_ENTRY-1:0]              e_err_r;
  logic         [N_ENTRY-1:0][  POS_W-1:0] e_n_r;
  logic         [N_ENTRY-1:0][DADDR_W-1:0] e_daddr_r;
  desc_t        [N_ENTRY-1:0]              e_desc_r;
  logic         [N_ENTRY-1:0][  SEQ_W-1:0] e_seq_r;
  cyc_t         [N_ENTRY-1:0]              e_time_r;
  ant_state_e   [N_ENTRY-1:0][  N_ANT-1:0] e_ast_r;
  ant_why_e     [N_ENTRY-1:0][  N_ANT-1:0] e_why_r;
  logic         [N_ENTRY-1:0][  N_ANT-1:0] e_deliv_r;
  desc_status_e [N_ENTRY-1:0]              e_code_r;
  logic         [N_ENTRY-1:0][  N_ANT-1:0] e_miss_r;
  logic         [ENTRY_W-1:0]              old_r;
  logic         [ENTRY_W-1:0]              new_r;
  logic         [ENTRY_W-1:0]              young;

  assign young = ~old_r;


  // LAST RESOLVED SYMBOL
  logic                  last_valid_r;
  tag_t                  last_tag_r;

  // RESULT REGISTER
  logic                  res_valid_r;
  desc_res_t             res_r;

  // TAIL
  logic      [POS_W-1:0] tail_delta;
  logic      [POS_W-1:0] restart_delta;

  // Distance from the old tail (or the head on restart) to the new tail, modulo the ring size
  always_comb begin
    tail_delta = POS_W'(i_tail) - POS_W'(tail_idx_r);
    if (i_tail < tail_idx_r) tail_delta = tail_delta + i_cfg.size;
    restart_delta = POS_W'(i_tail) - POS_W'(head_idx_r);
    if (i_tail < head_idx_r) restart_delta = restart_delta + i_cfg.size;
  end


  // MATCHING STEP
  /* verilator lint_off UNUSEDSIGNAL */
  dma_sym_t                s_sym;  // carrier bit is implied by the ring
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    s_valid;
  logic                    s_cap;
  logic                    s_dead;
  logic      [  POS_W-1:0] s_capn;
  tag_t                    s_tag;
  logic                    d_valid;
  logic      [ENTRY_W-1:0] d_idx;
  logic                    d_held;
  tag_t                    d_tag;
  logic                    d_cp_ext;
  logic      [   RB_W-1:0] d_first_rb;
  logic      [   RB_W-1:0] d_rb_cnt;
  logic                    d_before_cap;
  logic                    fetch_before_cap;
  logic                    d_bad_tag;
  logic                    d_bad_range;
  logic                    step_ok;

  logic                    st_pop;
  logic                    st_res;
  logic                    st_res_ok;
  desc_act_e               st_act;
  logic                    st_late;
  logic                    st_invalid;
  logic                    st_missing;

  logic                    sym_open;

  tba_dma_symq u_symq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_out_time (i_out_time),
      .i_lead     (i_lead),
      .i_tail_n   (tail_n_r),
      .i_running  (state_r == RING_RUNNING),
      .i_kill     (kill || (i_flush && state_r != RING_RUNNING)),
      .i_sym_valid(i_sym_valid),
      .i_sym      (i_sym),
      .o_space    (o_sym_space),
      .i_pop      (st_pop),
      .o_valid    (s_valid),
      .o_sym      (s_sym),
      .o_cap      (s_cap),
      .o_dead     (s_dead),
      .o_capn     (s_capn),
      .o_open     (sym_open)
  );
  assign s_tag = '{sfn: s_sym.sfn, subframe: s_sym.subframe, symbol: s_sym.symbol};

  always_comb begin
    d_valid = 1'b0;
    d_idx   = old_r;
    if (e_state_r[old_r] inside {E_REQ, E_READ, E_HELD}) begin
      d_valid = 1'b1;
    end else if (e_state_r[young] inside {E_REQ, E_READ, E_HELD}) begin
      d_valid = 1'b1;
      d_idx   = young;
    end
  end

  assign d_held = d_valid && (e_state_r[d_idx] == E_HELD);
  assign d_tag = e_desc_r[d_idx].tag;
  assign d_cp_ext = e_desc_r[d_idx].cp_ext;
  assign d_first_rb = e_desc_r[d_idx].first_rb;
  assign d_rb_cnt = e_desc_r[d_idx].rb_cnt;
  assign d_before_cap = pos_before(e_n_r[d_idx], s_capn);
  assign fetch_before_cap = pos_before(fetch_n_r, s_capn);
  assign d_bad_tag = (d_tag.subframe >= 4'(N_SUBFRAME)) ||
                     (d_tag.symbol >= (d_cp_ext ? 4'(SYM_PER_SF_EXT) :
                                                            4'(SYM_PER_SF_NORM)));
  assign d_bad_range = (d_rb_cnt == '0) ||
                       (({1'b0, d_first_rb} + {1'b0, d_rb_cnt}) >
                        {1'b0, s_sym.n_rb}) || (d_cp_ext != s_sym.cp_ext);
  assign step_ok = !res_valid_r;

  always_comb begin
    st_pop     = 1'b0;
    st_res     = 1'b0;
    st_res_ok  = 1'b0;
    st_act     = ACT_NONE;
    st_late    = 1'b0;
    st_invalid = 1'b0;
    st_missing = 1'b0;
    if (step_ok) begin
      if (s_valid && s_cap && s_dead) begin
        // ring not running at the deadline
        st_pop = 1'b1;
        st_res = 1'b1;
      end else if (state_r == RING_RUNNING && !kill) begin
        if (s_valid && s_cap && !(d_valid && d_before_cap) && !fetch_before_cap) begin
          st_pop     = 1'b1;
          st_res     = 1'b1;
          st_missing = 1'b1;
        end else if (d_held) begin
          if (e_err_r[d_idx]) begin
            st_act = ACT_BUS_ERR;
          end else if (d_bad_tag) begin
            st_act     = ACT_INVALID;
            st_invalid = 1'b1;
          end else if (last_valid_r && !tag_before(last_tag_r, d_tag)) begin
            st_act  = ACT_LATE;
            st_late = 1'b1;
          end else if (s_valid) begin
            if (tag_before(d_tag, s_tag)) begin
              // between the last resolved symbol and the oldest open one
              st_act     = last_valid_r ? ACT_INVALID : ACT_LATE;
              st_invalid = last_valid_r;
              st_late    = !last_valid_r;
            end else if (d_tag == s_tag) begin
              st_pop = 1'b1;
              st_res = 1'b1;
              if (d_bad_range) begin
                st_act     = ACT_INVALID;
                st_invalid = 1'b1;
              end else begin
                st_act    = ACT_MATCH;
                st_res_ok = 1'b1;
              end
            end else begin
              st_pop     = 1'b1;
              st_res     = 1'b1;
              st_missing = 1'b1;
            end
          end
        end
      end
    end
  end

  // RESULT AND EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else if (st_res) begin
      res_valid_r <= 1'b1;
    end else if (i_res_ack) begin
      res_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (st_res) begin
      res_r.car      <= 1'(CAR);
      res_r.seq      <= s_sym.seq;
      res_r.ok       <= st_res_ok;
      res_r.first_rb <= st_res_ok ? d_first_rb : '0;
      res_r.rb_cnt   <= st_res_ok ? d_rb_cnt : '0;
    end
  end

  logic evt_late_r;
  logic evt_invalid_r;
  logic evt_missing_r;
  logic evt_bus_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_late_r    <= 1'b0;
      evt_invalid_r <= 1'b0;
      evt_missing_r <= 1'b0;
      evt_bus_err_r <= 1'b0;
    end else begin
      evt_late_r <= st_late;
      evt_invalid_r <= st_invalid;
      evt_missing_r <= st_missing;
      evt_bus_err_r <= i_dd_valid && i_dd_last && !e_drop_r[i_dd_entry] &&
                       (i_dd_err || e_err_r[i_dd_entry]);
    end
  end

  // LAST RESOLVED TAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (i_flush || restart) begin
      last_valid_r <= 1'b0;
    end else if (st_pop) begin
      last_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (st_pop) begin
      last_tag_r <= s_tag;
    end
  end


  // FETCH
  logic alloc;
  logic any_req;

  always_comb begin
    any_req = 1'b0;
    for (int unsigned e = 0; e < N_ENTRY; e++) begin
      if (e_state_r[e] == E_REQ) any_req = 1'b1;
    end
  end

  assign alloc = (state_r == RING_RUNNING) && !kill && (e_state_r[new_r] == E_FREE) && !any_req &&
                 (fetch_n_r != tail_n_r);

  // STATUS WRITE REQUEST
  logic               wsel_valid;
  logic [ENTRY_W-1:0] wsel;

  always_comb begin
    wsel_valid = 1'b0;
    wsel       = old_r;
    if (e_state_r[old_r] == E_STAT) begin
      wsel_valid = 1'b1;
    end else if (e_state_r[young] == E_STAT) begin
      wsel_valid = 1'b1;
      wsel       = young;
    end
  end

  assign o_wreq_valid = wsel_valid;
  assign o_wreq_entry = wsel;
  assign o_wreq_addr  = {e_daddr_r[wsel], 6'd0} | STATUS_OFFSET;
  assign o_wreq_data  = {1'b1, 19'd0, e_miss_r[wsel], e_code_r[wsel]};

  // ENTRY UPDATE
  logic pop_entry;

  assign pop_entry = (e_state_r[old_r] == E_RETIRE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_state_r  <= '{default: E_FREE};
      e_drop_r   <= '0;
      e_nohead_r <= '0;
      e_err_r    <= '0;
      old_r      <= '0;
      new_r      <= '0;
      for (int unsigned e = 0; e < N_ENTRY; e++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          e_ast_r[e][a]   <= ANT_END;
          e_why_r[e][a]   <= WHY_NONE;
          e_deliv_r[e][a] <= 1'b0;
        end
      end
    end else begin
      for (int unsigned e = 0; e < N_ENTRY; e++) begin
        entry_state_e st;
        st = e_state_r[e];

        // allocation and read progress
        if (alloc && (ENTRY_W'(e) == new_r)) begin
          st = E_REQ;
          e_drop_r[e]   <= 1'b0;
          e_nohead_r[e] <= 1'b0;
          e_err_r[e]    <= 1'b0;
        end
        if (st == E_REQ && i_dreq_ack && (ENTRY_W'(e) == o_dreq_entry)) begin
          st = E_READ;
        end
        if (st == E_READ && i_dd_valid && (ENTRY_W'(e) == i_dd_entry)) begin
          if (i_dd_err) e_err_r[e] <= 1'b1;
          if (i_dd_last) begin
            st = e_drop_r[e] ? E_RETIRE : E_HELD;
          end
        end

        // matching step outcome
        if (st_act != ACT_NONE && ENTRY_W'(e) == d_idx && st == E_HELD) begin
          case (st_act)
            ACT_MATCH: begin
              st = E_MATCH;
              e_seq_r[e]  <= s_sym.seq;
              e_time_r[e] <= s_sym.t_start;
              for (int unsigned a = 0; a < N_ANT; a++) begin
                e_ast_r[e][a]   <= ANT_WAIT;
                e_why_r[e][a]   <= WHY_NONE;
                e_deliv_r[e][a] <= 1'b0;
              end
            end
            ACT_LATE: begin
              st = E_STAT;
              e_code_r[e] <= DSTAT_LATE;
              e_miss_r[e] <= '1;
            end
            ACT_INVALID: begin
              st = E_STAT;
              e_code_r[e] <= DSTAT_INVALID;
              e_miss_r[e] <= '1;
            end
            ACT_BUS_ERR: begin
              st = E_STAT;
              e_code_r[e] <= DSTAT_BUS_ERR;
              e_miss_r[e] <= '1;
            end
            ACT_NONE: ;
            default:  ;
          endcase
        end

        // per-antenna grid progress
        if (st == E_MATCH && e_state_r[e] == E_MATCH) begin
          ant_state_e [N_ANT-1:0] ast;
          ant_why_e   [N_ANT-1:0] why;
          logic       [N_ANT-1:0] deliv;
          logic                   all_end;
          ast   = e_ast_r[e];
          why   = e_why_r[e];
          deliv = e_deliv_r[e];
          for (int unsigned a = 0; a < N_ANT; a++) begin
            if (i_start_valid && i_start_entry == ENTRY_W'(e) && i_start_ant == 2'(a) &&
                ast[a] == ANT_WAIT) begin
              ast[a] = ANT_RUN;
            end
            if (i_end[a] && i_end_entry[a] == ENTRY_W'(e) && ast[a] == ANT_RUN) begin
              ast[a]   = ANT_END;
              deliv[a] = i_end_ok[a];
              if (i_end_err[a]) why[a] = WHY_ERR;
            end
            if (i_zero_valid && i_zero.id.stream[0] == 1'(CAR) &&
                i_zero.id.stream[2:1] == 2'(a) && i_zero.id.seq == e_seq_r[e] &&
                ast[a] != ANT_END && why[a] == WHY_NONE) begin
              why[a] = (i_zero.reason inside {ZERO_GRID_LATE, ZERO_START_LATE}) ? WHY_LATE :
                                                                                   WHY_ABORT;
              if (ast[a] == ANT_WAIT) ast[a] = ANT_END;
            end
            if (kill && ast[a] != ANT_END) begin
              if (why[a] == WHY_NONE) why[a] = WHY_ABORT;
              if (ast[a] == ANT_WAIT) ast[a] = ANT_END;
            end
          end
          all_end = 1'b1;
          for (int unsigned a = 0; a < N_ANT; a++) begin
            if (ast[a] != ANT_END) all_end = 1'b0;
          end
          e_ast_r[e]   <= ast;
          e_why_r[e]   <= why;
          e_deliv_r[e] <= deliv;
          if (all_end) begin
            logic any_abort;
            logic any_err;
            logic any_late;
            any_abort = 1'b0;
            any_err   = 1'b0;
            any_late  = 1'b0;
            for (int unsigned a = 0; a < N_ANT; a++) begin
              if (!deliv[a]) begin
                if (why[a] == WHY_ABORT) any_abort = 1'b1;
                else if (why[a] == WHY_ERR) any_err = 1'b1;
                else any_late = 1'b1;
              end
            end
            st = E_STAT;
            e_miss_r[e] <= ~deliv;
            e_code_r[e] <= any_abort ? DSTAT_ABORTED :
                           any_err ? DSTAT_BUS_ERR :
                           any_late ? DSTAT_GRID_LATE : DSTAT_DONE;
          end
        end

        // abort of descriptors not yet consumed
        if (kill) begin
          if (st == E_REQ) begin
            st = E_RETIRE;
            e_nohead_r[e] <= 1'b1;
          end else if (st == E_READ) begin
            e_drop_r[e]   <= 1'b1;
            e_nohead_r[e] <= 1'b1;
          end else if (st == E_HELD) begin
            st = E_STAT;
            e_code_r[e] <= DSTAT_ABORTED;
            e_miss_r[e] <= '1;
          end
        end

        // status write
        if (st == E_STAT && i_wreq_ack && wsel == ENTRY_W'(e)) begin
          st = E_WRITE;
        end
        if (st == E_WRITE && i_wdone && i_wdone_entry == ENTRY_W'(e)) begin
          st = E_RETIRE;
        end
        if (st == E_RETIRE && pop_entry && old_r == ENTRY_W'(e)) begin
          st = E_FREE;
        end
        e_state_r[e] <= st;
      end
      if (alloc) new_r <= ~new_r;
      if (pop_entry) old_r <= ~old_r;
    end
  end

  // Read data beats: tag and RB range in beat 0, two grid addresses in each of beats 1 and 2
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      e_n_r[new_r]     <= fetch_n_r;
      e_daddr_r[new_r] <= i_cfg.base[AXI_ADDR_W-1:6] + DADDR_W'(fetch_idx_r);
    end
    if (i_dd_valid) begin
      case (i_dd_beat)
        2'd0: begin
          e_desc_r[i_dd_entry].tag.symbol   <= i_dd_data[3:0];
          e_desc_r[i_dd_entry].tag.subframe <= i_dd_data[7:4];
          e_desc_r[i_dd_entry].tag.sfn      <= i_dd_data[17:8];
          e_desc_r[i_dd_entry].cp_ext       <= i_dd_data[24];
          e_desc_r[i_dd_entry].first_rb     <= i_dd_data[32+:RB_W];
          e_desc_r[i_dd_entry].rb_cnt       <= i_dd_data[48+:RB_W];
        end
        2'd1: begin
          e_desc_r[i_dd_entry].gaddr[0] <= i_dd_data[4+:GADDR_W];
          e_desc_r[i_dd_entry].gaddr[1] <= i_dd_data[68+:GADDR_W];
        end
        2'd2: begin
          e_desc_r[i_dd_entry].gaddr[2] <= i_dd_data[4+:GADDR_W];
          e_desc_r[i_dd_entry].gaddr[3] <= i_dd_data[68+:GADDR_W];
        end
        default: ;
      endcase
    end
  end

  // RING POINTERS AND STATE
  assign drained = (e_state_r[0] == E_FREE) && (e_state_r[1] == E_FREE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= RING_IDLE;
      en_r           <= 1'b0;
      restart_pend_r <= 1'b0;
      head_idx_r     <= '0;
      head_n_r       <= '0;
      fetch_idx_r    <= '0;
      fetch_n_r      <= '0;
      tail_idx_r     <= '0;
      tail_n_r       <= '0;
    end else begin
      en_r <= i_en;
      if (i_en && !en_r && (state_r == RING_ABORTING || i_hold)) restart_pend_r <= 1'b1;
      else if (!i_en || restart) restart_pend_r <= 1'b0;

      case (state_r)
        RING_IDLE:     if (restart) state_r <= RING_RUNNING;
        RING_RUNNING:  if (kill) state_r <= RING_ABORTING;
        RING_ABORTING: if (drained) state_r <= RING_IDLE;
        default:       state_r <= RING_IDLE;
      endcase

      if (pop_entry && !e_nohead_r[old_r]) begin
        head_idx_r <= (32'(head_idx_r) + 1 == 32'(i_cfg.size)) ? '0 : head_idx_r + 1'b1;
        head_n_r   <= head_n_r + 1'b1;
      end

      if (restart) begin
        fetch_idx_r <= head_idx_r;
        fetch_n_r   <= head_n_r;
        tail_idx_r  <= i_tail;
        tail_n_r    <= head_n_r + restart_delta;
      end else begin
        if (alloc) begin
          fetch_idx_r <= (32'(fetch_idx_r) + 1 == 32'(i_cfg.size)) ? '0 : fetch_idx_r + 1'b1;
          fetch_n_r   <= fetch_n_r + 1'b1;
        end
        if (i_tail_wr) begin
          tail_idx_r <= i_tail;
          tail_n_r   <= tail_n_r + tail_delta;
        end
      end
    end
  end

  // OUTPUTS
  logic req_found;
  logic [ENTRY_W-1:0] req_entry;

  always_comb begin
    req_found = 1'b0;
    req_entry = '0;
    for (int unsigned e = 0; e < N_ENTRY; e++) begin
      if (e_state_r[e] == E_REQ) begin
        req_found = 1'b1;
        req_entry = ENTRY_W'(e);
      end
    end
  end

  assign o_dreq_valid = req_found && !kill;
  assign o_dreq_entry = req_entry;
  assign o_dreq_addr  = {e_daddr_r[req_entry], 6'd0};

  always_comb begin
    for (int unsigned e = 0; e < N_ENTRY; e++) begin
      o_e_match[e] = (e_state_r[e] == E_MATCH) && (state_r == RING_RUNNING);
      for (int unsigned a = 0; a < N_ANT; a++) begin
        o_e_wait[e][a] = (e_ast_r[e][a] == ANT_WAIT);
      end
    end
  end

  assign o_e_time      = e_time_r;
  assign o_e_seq       = e_seq_r;
  assign o_e_desc      = e_desc_r;
  assign o_old         = old_r;
  assign o_drop        = kill;
  assign o_head        = head_idx_r;
  assign o_state       = state_r;
  assign o_res_valid   = res_valid_r;
  assign o_res         = res_r;
  assign o_evt_late    = evt_late_r;
  assign o_evt_invalid = evt_invalid_r;
  assign o_evt_missing = evt_missing_r;
  assign o_evt_bus_err = evt_bus_err_r;
  assign o_busy        = !drained || sym_open || res_valid_r || (state_r == RING_ABORTING);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sym_car :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_valid |-> i_sym.car == 1'(CAR))
  else $error("tba_dma_ring%0d: symbol of the other carrier", CAR);

  a_dd_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dd_valid |-> e_state_r[i_dd_entry] == E_READ)
  else $error("tba_dma_ring%0d: descriptor data for an entry not reading", CAR);

  a_wdone_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wdone |-> e_state_r[i_wdone_entry] == E_WRITE)
  else $error("tba_dma_ring%0d: status response for an entry not writing", CAR);

  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (res_valid_r && !i_res_ack) |=> res_valid_r && $stable(
      res_r
  ))
  else $error("tba_dma_ring%0d: result lost", CAR);

  a_fetch_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == RING_RUNNING) |-> !pos_before(
      tail_n_r, fetch_n_r
  ))
  else $error("tba_dma_ring%0d: fetch pointer passed the tail", CAR);

  a_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == RING_RUNNING) |-> (i_cfg.size >= 11'd2) && (i_cfg.size <= 11'd1024) &&
                   (32'(head_idx_r) < 32'(i_cfg.size)))
  else $error("tba_dma_ring%0d: ring size out of range", CAR);
`endif

endmodule
