// Grid fetch engine: deadline-ordered job pick, burst issue, slot ownership and the beat path to tba_grid.
module tba_dma_grid
  import tba_pkg::*;
  import tba_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // matched descriptors of both rings
    input logic  [N_CAR-1:0][N_ENTRY-1:0]            i_e_match,
    input logic  [N_CAR-1:0][N_ENTRY-1:0][N_ANT-1:0] i_e_wait,
    input cyc_t  [N_CAR-1:0][N_ENTRY-1:0]            i_e_time,
    input logic  [N_CAR-1:0][N_ENTRY-1:0][SEQ_W-1:0] i_e_seq,
    input desc_t [N_CAR-1:0][N_ENTRY-1:0]            i_e_desc,
    input logic  [N_CAR-1:0][ENTRY_W-1:0]            i_old,
    input logic  [N_CAR-1:0]                         i_drop,

    output logic [   N_CAR-1:0]              o_start_valid,
    output logic [ ENTRY_W-1:0]              o_start_entry,
    output logic [         1:0]              o_start_ant,
    output logic [N_STREAM-1:0]              o_end,
    output logic [N_STREAM-1:0]              o_end_ok,
    output logic [N_STREAM-1:0]              o_end_err,
    output logic [N_STREAM-1:0][ENTRY_W-1:0] o_end_entry,

    input logic                     i_zero_valid,
    // the zero reason matters to the ring engines only
    /* verilator lint_off UNUSEDSIGNAL */
    input job_zero_t                i_zero,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [N_STREAM-1:0] i_slot_free,
    input logic                     i_flush,

    // burst requests
    output logic                  o_req_valid,
    output logic [AXI_ADDR_W-1:0] o_req_addr,
    output logic [           7:0] o_req_len,
    input  logic                  i_req_ack,

    // grid read data, one registered beat per cycle
    input  logic                  i_rfire,
    input  logic                  i_beat_valid,
    input  logic [AXI_DATA_W-1:0] i_beat_data,
    input  logic [           1:0] i_beat_resp,
    input  logic                  i_beat_last,
    output logic                  o_room,

    output logic       o_grid_wvalid,
    output grid_beat_t o_grid_wbeat,
    input  logic       i_grid_wready,
    output logic       o_done_valid,
    output job_id_t    o_done,
    output logic       o_err_valid,
    output job_id_t    o_err,
    output logic       o_evt_bus_err,
    output logic       o_busy
);

  localparam int unsigned BF_DEPTH = 8;
  localparam int unsigned BF_W = 3;
  localparam int unsigned OF_DEPTH = 4;
  localparam int unsigned OF_W = 2;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic                gen;
    logic                first;
    logic [RB_W-1:0]     first_rb;
    logic                last;
  } burst_t;

  typedef struct packed {
    grid_beat_t beat;
    logic       job_last;
    logic       gen;
  } out_t;

  // PER-STREAM JOB STATE
  logic [N_STREAM-1:0]              own_r;
  logic [N_STREAM-1:0]              act_r;
  logic [N_STREAM-1:0]              drop_r;
  logic [N_STREAM-1:0]              err_r;
  logic [N_STREAM-1:0]              rel_r;
  logic [N_STREAM-1:0]              gen_r;
  logic [N_STREAM-1:0][  SEQ_W-1:0] seq_r;
  logic [N_STREAM-1:0][ENTRY_W-1:0] entry_r;
  logic [N_STREAM-1:0][ INFL_W-1:0] infl_r;
  logic                             flush_pend_r;

  // STAGE A: OLDEST CANDIDATE PER CARRIER
  logic [   N_CAR-1:0]              a_valid_r;
  logic [   N_CAR-1:0][ENTRY_W-1:0] a_entry_r;
  logic [   N_CAR-1:0][        1:0] a_ant_r;
  cyc_t [   N_CAR-1:0]              a_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= '0;
    end else begin
      for (int unsigned c = 0; c < N_CAR; c++) begin
        logic [N_ENTRY-1:0][N_ANT-1:0] mask;
        logic [ENTRY_W-1:0]            e_sel;
        logic                          found;
        logic [        1:0]            ant;
        for (int unsigned e = 0; e < N_ENTRY; e++) begin
          for (int unsigned a = 0; a < N_ANT; a++) begin
            mask[e][a] = i_e_match[c][e] && i_e_wait[c][e][a] && !own_r[2*a+c];
          end
        end
        found = 1'b1;
        e_sel = i_old[c];
        if (mask[i_old[c]] == '0) begin
          e_sel = ~i_old[c];
          found = (mask[~i_old[c]] != '0);
        end
        ant = 2'd3;
        for (int unsigned k = 0; k < N_ANT; k++) begin
          if (mask[e_sel][N_ANT-1-k]) ant = 2'(N_ANT - 1 - k);
        end
        a_valid_r[c] <= found;
        a_entry_r[c] <= e_sel;
        a_ant_r[c]   <= ant;
        a_time_r[c]  <= i_e_time[c][e_sel];
      end
    end
  end

  // STAGE B: EARLIEST DEADLINE, TIES TO THE LOWER STREAM
  logic               b_valid_r;
  logic               b_car_r;
  logic [ENTRY_W-1:0] b_entry_r;
  logic [        1:0] b_ant_r;
  logic               pick_one;

  assign pick_one = a_valid_r[1] && (!a_valid_r[0] || time_before(
      a_time_r[1], a_time_r[0]
  ) || ((a_time_r[1] == a_time_r[0]) && (a_ant_r[1] < a_ant_r[0])));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_car_r   <= 1'b0;
      b_entry_r <= '0;
      b_ant_r   <= '0;
    end else begin
      b_valid_r <= |a_valid_r;
      b_car_r   <= pick_one;
      b_entry_r <= a_entry_r[pick_one];
      b_ant_r   <= a_ant_r[pick_one];
    end
  end

  // STAGE C: START, CHECKED AGAINST THE CURRENT STATE
  logic                iss_valid_r;
  logic [STREAM_W-1:0] b_stream;
  logic                start;
  logic [ GADDR_W-1:0] b_gaddr;
  logic [    RB_W-1:0] b_first_rb;
  logic [    RB_W-1:0] b_rb_cnt;

  assign b_stream = {b_ant_r, b_car_r};
  assign b_gaddr = i_e_desc[b_car_r][b_entry_r].gaddr[b_ant_r];
  assign b_first_rb = i_e_desc[b_car_r][b_entry_r].first_rb;
  assign b_rb_cnt = i_e_desc[b_car_r][b_entry_r].rb_cnt;
  assign start = b_valid_r && !iss_valid_r && !flush_pend_r && !i_flush &&
                 i_e_match[b_car_r][b_entry_r] && i_e_wait[b_car_r][b_entry_r][b_ant_r] &&
                 !own_r[b_stream] && !i_drop[b_car_r] &&
                 !(i_zero_valid && i_zero.id.stream == b_stream);

  always_comb begin
    o_start_valid = '0;
    o_start_valid[b_car_r] = start;
  end

  assign o_start_entry = b_entry_r;
  assign o_start_ant   = b_ant_r;

  // ISSUER
  logic [STREAM_W-1:0] iss_stream_r;
  logic [ GADDR_W-1:0] iss_addr_r;
  logic [ BEATS_W-1:0] iss_left_r;
  logic [ BEATS_W-1:0] iss_len_r;
  logic                iss_len_ok_r;
  logic                iss_first_r;
  logic [    RB_W-1:0] iss_first_rb_r;
  logic [ BEATS_W-1:0] len_calc;
  logic [ BEATS_W-1:0] to_page;
  logic                iss_stop;

  always_comb begin
    to_page  = BEATS_W'(PAGE_BEATS) - BEATS_W'(iss_addr_r[7:0]);
    len_calc = BEATS_W'(AXI_MAX_BURST);
    if (iss_left_r < len_calc) len_calc = iss_left_r;
    if (to_page < len_calc) len_calc = to_page;
  end

  assign iss_stop    = drop_r[iss_stream_r];
  assign o_req_valid = iss_valid_r && iss_len_ok_r && !iss_stop;
  assign o_req_addr  = {iss_addr_r, 4'd0};
  assign o_req_len   = 8'(iss_len_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_r  <= 1'b0;
      iss_len_ok_r <= 1'b0;
    end else if (start) begin
      iss_valid_r  <= 1'b1;
      iss_len_ok_r <= 1'b0;
    end else if (iss_valid_r) begin
      if (iss_stop) begin
        iss_valid_r <= 1'b0;
      end else if (!iss_len_ok_r) begin
        iss_len_ok_r <= 1'b1;
      end else if (i_req_ack) begin
        iss_len_ok_r <= 1'b0;
        iss_valid_r  <= (iss_left_r != iss_len_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      iss_stream_r   <= b_stream;
      iss_addr_r     <= b_gaddr;
      iss_left_r     <= {1'b0, b_rb_cnt, 1'b0} + BEATS_W'(b_rb_cnt);
      iss_first_r    <= 1'b1;
      iss_first_rb_r <= b_first_rb;
    end else if (iss_valid_r && !iss_len_ok_r) begin
      iss_len_r <= len_calc;
    end else if (iss_valid_r && i_req_ack) begin
      iss_addr_r  <= iss_addr_r + GADDR_W'(iss_len_r);
      iss_left_r  <= iss_left_r - iss_len_r;
      iss_first_r <= 1'b0;
    end
  end

  // BURST FIFO
  burst_t [BF_DEPTH-1:0] bf_r;
  logic   [    BF_W-1:0] bf_wr_r;
  logic   [    BF_W-1:0] bf_rd_r;
  logic   [      BF_W:0] bf_cnt_r;
  burst_t                bf_head;
  logic                  bf_pop;
  logic                  bf_push;

  assign bf_push = i_req_ack;
  assign bf_head = bf_r[bf_rd_r];
  assign bf_pop  = i_beat_valid && i_beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bf_wr_r  <= '0;
      bf_rd_r  <= '0;
      bf_cnt_r <= '0;
    end else begin
      if (bf_push) bf_wr_r <= bf_wr_r + 1'b1;
      if (bf_pop) bf_rd_r <= bf_rd_r + 1'b1;
      bf_cnt_r <= bf_cnt_r + (BF_W + 1)'(bf_push) - (BF_W + 1)'(bf_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (bf_push) begin
      bf_r[bf_wr_r] <= '{
          stream: iss_stream_r,
          gen: gen_r[iss_stream_r],
          first: iss_first_r,
          first_rb: iss_first_rb_r,
          last: (iss_left_r == iss_len_r)
      };
    end
  end

  // BEAT PATH
  logic                burst_start_r;  // next beat opens a burst
  logic [    RB_W-1:0] run_rb_r;
  logic [         1:0] run_phase_r;
  logic [    RB_W-1:0] cur_rb;
  logic [         1:0] cur_phase;
  logic [STREAM_W-1:0] beat_stream;
  logic                beat_current;
  logic                beat_err;
  logic                beat_keep;
  logic                err_now;

  assign beat_stream  = bf_head.stream;
  assign beat_current = act_r[beat_stream] && (bf_head.gen == gen_r[beat_stream]);
  assign beat_err     = (i_beat_resp != AXI_RESP_OKAY);
  assign beat_keep    = i_beat_valid && beat_current && !drop_r[beat_stream] && !beat_err;
  assign err_now      = i_beat_valid && beat_current && !drop_r[beat_stream] && beat_err;

  always_comb begin
    if (burst_start_r && bf_head.first) begin
      cur_rb    = bf_head.first_rb;
      cur_phase = 2'd0;
    end else begin
      cur_rb    = run_rb_r;
      cur_phase = run_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_start_r <= 1'b1;
    end else if (i_beat_valid) begin
      burst_start_r <= i_beat_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      if (cur_phase == 2'd2) begin
        run_phase_r <= 2'd0;
        run_rb_r    <= cur_rb + 1'b1;
      end else begin
        run_phase_r <= cur_phase + 1'b1;
        run_rb_r    <= cur_rb;
      end
    end
  end

  // OUTPUT FIFO TOWARD TBA_GRID
  out_t [OF_DEPTH-1:0] of_r;
  logic [    OF_W-1:0] of_wr_r;
  logic [    OF_W-1:0] of_rd_r;
  logic [      OF_W:0] of_cnt_r;
  logic [      OF_W:0] of_cnt_nxt;
  logic                of_pop;
  logic                room_r;
  out_t                of_head;

  assign of_head    = of_r[of_rd_r];
  assign of_pop     = (of_cnt_r != '0) && i_grid_wready;
  assign of_cnt_nxt = of_cnt_r + (OF_W + 1)'(beat_keep) - (OF_W + 1)'(of_pop);

  // Room for every beat already accepted on R plus one more next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      of_wr_r  <= '0;
      of_rd_r  <= '0;
      of_cnt_r <= '0;
      room_r   <= 1'b0;
    end else begin
      if (beat_keep) of_wr_r <= of_wr_r + 1'b1;
      if (of_pop) of_rd_r <= of_rd_r + 1'b1;
      of_cnt_r <= of_cnt_nxt;
      room_r   <= (32'(of_cnt_nxt) + 32'(i_rfire) + 1 <= OF_DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_keep) begin
      of_r[of_wr_r] <= '{
          beat: '{slot: beat_stream, rb: cur_rb, beat: cur_phase, data: i_beat_data},
          job_last: bf_head.last && i_beat_last,
          gen: bf_head.gen
      };
    end
  end

  assign o_grid_wvalid = (of_cnt_r != '0);
  assign o_grid_wbeat  = of_head.beat;
  assign o_room        = room_r;

  // JOB COMPLETION
  logic [STREAM_W-1:0] pop_stream;
  logic                deliver;

  assign pop_stream = of_head.beat.slot;
  assign deliver = of_pop && of_head.job_last && act_r[pop_stream] && !drop_r[pop_stream] &&
                   (of_head.gen == gen_r[pop_stream]);

  // STREAM STATE UPDATE
  logic [N_STREAM-1:0]             own_nxt;
  logic [N_STREAM-1:0]             act_nxt;
  logic [N_STREAM-1:0]             drop_nxt;
  logic [N_STREAM-1:0]             err_nxt;
  logic [N_STREAM-1:0]             rel_nxt;
  logic [N_STREAM-1:0][INFL_W-1:0] infl_nxt;
  logic [N_STREAM-1:0]             end_nxt;
  logic [N_STREAM-1:0]             end_ok_nxt;
  logic                            flush_release;
  logic                            all_idle;

  always_comb begin
    all_idle = !iss_valid_r;
    for (int unsigned s = 0; s < N_STREAM; s++) begin
      if (act_r[s] || infl_r[s] != '0) all_idle = 1'b0;
    end
  end

  assign flush_release = flush_pend_r && all_idle && !i_flush;

  always_comb begin
    for (int unsigned s = 0; s < N_STREAM; s++) begin
      logic issuing;
      own_nxt[s] = own_r[s];
      act_nxt[s] = act_r[s];
      drop_nxt[s] = drop_r[s];
      err_nxt[s] = err_r[s];
      rel_nxt[s] = rel_r[s];
      end_nxt[s] = 1'b0;
      end_ok_nxt[s] = 1'b0;
      infl_nxt[s]   = infl_r[s] + INFL_W'(i_req_ack && iss_stream_r == STREAM_W'(s)) -
                      INFL_W'(bf_pop && beat_stream == STREAM_W'(s));
      issuing = iss_valid_r && (iss_stream_r == STREAM_W'(s));

      // IFFT has read the slot
      if (i_slot_free[s]) begin
        own_nxt[s] = 1'b0;
        rel_nxt[s] = 1'b0;
      end

      // last beat taken by tba_grid
      if (deliver && pop_stream == STREAM_W'(s)) begin
        act_nxt[s]    = 1'b0;
        end_nxt[s]    = 1'b1;
        end_ok_nxt[s] = 1'b1;
      end

      // read error, job zeroed or carrier aborted
      if (err_now && beat_stream == STREAM_W'(s)) begin
        err_nxt[s]  = 1'b1;
        drop_nxt[s] = 1'b1;
        rel_nxt[s]  = 1'b1;
      end
      if (i_zero_valid && i_zero.id.stream == STREAM_W'(s) && own_nxt[s] &&
          i_zero.id.seq == seq_r[s]) begin
        if (act_nxt[s]) drop_nxt[s] = 1'b1;
        rel_nxt[s] = 1'b1;
      end
      if (i_drop[s%N_CAR] && act_nxt[s]) begin
        drop_nxt[s] = 1'b1;
        rel_nxt[s]  = 1'b1;
      end

      // a dropped job ends once nothing is in flight
      if (act_nxt[s] && drop_nxt[s] && infl_nxt[s] == '0 && !issuing) begin
        act_nxt[s] = 1'b0;
        end_nxt[s] = 1'b1;
      end
      if (rel_nxt[s] && !act_nxt[s] && infl_nxt[s] == '0 && !issuing) begin
        own_nxt[s] = 1'b0;
        rel_nxt[s] = 1'b0;
      end
      if (flush_release) begin
        own_nxt[s] = 1'b0;
        rel_nxt[s] = 1'b0;
      end

      // new job claims the slot
      if (start && b_stream == STREAM_W'(s)) begin
        own_nxt[s]  = 1'b1;
        act_nxt[s]  = 1'b1;
        drop_nxt[s] = 1'b0;
        err_nxt[s]  = 1'b0;
        rel_nxt[s]  = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r        <= '0;
      act_r        <= '0;
      drop_r       <= '0;
      err_r        <= '0;
      rel_r        <= '0;
      gen_r        <= '0;
      infl_r       <= '0;
      flush_pend_r <= 1'b0;
    end else begin
      own_r  <= own_nxt;
      act_r  <= act_nxt;
      drop_r <= drop_nxt;
      err_r  <= err_nxt;
      rel_r  <= rel_nxt;
      infl_r <= infl_nxt;
      if (start) gen_r[b_stream] <= !gen_r[b_stream];
      if (i_flush) flush_pend_r <= 1'b1;
      else if (flush_release) flush_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      seq_r[b_stream]   <= i_e_seq[b_car_r][b_entry_r];
      entry_r[b_stream] <= b_entry_r;
    end
  end

  // REGISTERED REPORTS
  logic    [N_STREAM-1:0] end_r;
  logic    [N_STREAM-1:0] end_ok_r;
  logic    [N_STREAM-1:0] end_err_r;
  logic                   done_valid_r;
  job_id_t                done_r;
  logic                   err_valid_r;
  job_id_t                err_id_r;
  logic                   evt_bus_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r         <= '0;
      end_ok_r      <= '0;
      end_err_r     <= '0;
      done_valid_r  <= 1'b0;
      err_valid_r   <= 1'b0;
      evt_bus_err_r <= 1'b0;
    end else begin
      end_r         <= end_nxt;
      end_ok_r      <= end_ok_nxt;
      end_err_r     <= err_nxt;
      done_valid_r  <= deliver;
      err_valid_r   <= err_now;
      evt_bus_err_r <= err_now;
    end
  end

  always_ff @(posedge i_clk) begin
    done_r   <= '{stream: pop_stream, seq: seq_r[pop_stream]};
    err_id_r <= '{stream: beat_stream, seq: seq_r[beat_stream]};
  end

  assign o_end = end_r;
  assign o_end_ok = end_ok_r;
  assign o_end_err = end_err_r;
  assign o_end_entry = entry_r;
  assign o_done_valid = done_valid_r;
  assign o_done = done_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_id_r;
  assign o_evt_bus_err = evt_bus_err_r;
  assign o_busy        = !all_idle || (of_cnt_r != '0) || (rel_r != '0) || flush_pend_r ||
                         (bf_cnt_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_burst_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bf_push |-> (bf_cnt_r < (BF_W + 1)'(MAX_GRID_READS)) || bf_pop)
  else $error("tba_dma_grid: more grid bursts than read slots");

  a_beat_without_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> bf_cnt_r != '0)
  else $error("tba_dma_grid: grid beat with no burst in flight");

  a_out_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beat_keep |-> (of_cnt_r < (OF_W + 1)'(OF_DEPTH)) || of_pop)
  else $error("tba_dma_grid: output FIFO overflow");

  a_free_while_fetching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_slot_free & act_r) == '0)
  else $error("tba_dma_grid: slot freed while its grid is being fetched");

  a_burst_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_req_valid |-> (32'(iss_addr_r[7:0]) + 32'(iss_len_r) <= PAGE_BEATS) &&
                   (iss_len_r != '0) && (iss_len_r <= BEATS_W'(AXI_MAX_BURST)))
  else $error("tba_dma_grid: burst crosses 4 KiB or has a bad length");

  a_start_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !own_r[b_stream])
  else $error("tba_dma_grid: job started on an owned slot");
`endif

endmodule
