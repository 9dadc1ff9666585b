// Symbol queues, hand-over and page frees of tba_cpw.
module tba_cpw_queue
  import tba_pkg::*;
  import tba_cpw_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cyc_t                          i_out_time,
    input  logic                          i_flush,
    input  logic                          i_play_valid,
    input  play_t                         i_play,
    output logic                          o_play_ready,
    output logic                          o_late_taken,
    input  logic     [      STREAM_W-1:0] i_head_stream,      // stage 0 slot
    output logic     [   CPW_ENTRY_W-1:0] o_head_entry,
    output logic                          o_head_playable,
    output cpw_sym_t                      o_head_sym,
    input  logic                          i_update,           // stage 3 slot
    input  logic     [      STREAM_W-1:0] i_update_stream,
    input  logic     [   CPW_ENTRY_W-1:0] i_update_entry,
    input  logic                          i_update_gate_end,
    input  logic                          i_update_expired,
    input  logic                          i_normal_free,
    input  logic     [CPW_PAGE_IDX_W-1:0] i_normal_index,
    input  logic     [        PAGE_W-1:0] i_normal_page,
    output logic                          o_page_free_valid,
    output logic     [        PAGE_W-1:0] o_page_free,
    output logic                          o_busy
);

  // SYMBOL QUEUES
  cpw_sym_t [N_STREAM-1:0][CPW_ENTRIES-1:0]                    entry_r;
  logic     [N_STREAM-1:0][CPW_ENTRIES-1:0]                    playable_r;
  logic     [N_STREAM-1:0][CPW_ENTRIES-1:0][PAGES_PER_SYM-1:0] held_r;
  logic     [N_STREAM-1:0][CPW_ENTRIES-1:0][PAGES_PER_SYM-1:0] release_r;
  logic     [N_STREAM-1:0][CPW_ENTRY_W-1:0]                    rd_ptr_r;
  logic     [N_STREAM-1:0][CPW_ENTRY_W-1:0]                    wr_ptr_r;
  logic     [N_STREAM-1:0][CPW_ENTRIES-1:0]                    occupied;

  function automatic logic [CPW_ENTRY_W-1:0] next_entry(logic [CPW_ENTRY_W-1:0] index);
    return (index == CPW_ENTRY_W'(CPW_ENTRIES - 1)) ? '0 : index + 1'b1;
  endfunction

  // Entry indexes never reach 3; reading 3 as entry 2 keeps every read inside the array
  function automatic logic [CPW_ENTRY_W-1:0] entry_sel(logic [CPW_ENTRY_W-1:0] index);
    return index[1] ? CPW_ENTRY_W'(CPW_ENTRIES - 1) : {1'b0, index[0]};
  endfunction

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      for (int e = 0; e < CPW_ENTRIES; e++) begin
        occupied[s][e] = playable_r[s][e] || (held_r[s][e] != '0) || (release_r[s][e] != '0);
      end
    end
  end

  // HANDOVER
  cyc_t                deadline_r;  // out_time + CPW_READAHEAD
  logic [STREAM_W-1:0] play_stream;
  logic                play_fire;
  logic                play_late;
  logic                play_drop;

  always_ff @(posedge i_clk) begin
    deadline_r <= i_out_time + cyc_t'(CPW_READAHEAD + 1);
  end

  assign play_stream     = i_play.id.stream;
  assign o_play_ready    = i_rst_n && !occupied[play_stream][entry_sel(wr_ptr_r[play_stream])];
  assign play_fire       = i_play_valid && o_play_ready;
  assign play_late       = $signed(i_play.t_start - deadline_r) < 0;
  assign play_drop       = i_flush;
  assign o_late_taken    = play_fire && play_late && !play_drop;

  // HEAD ENTRY
  assign o_head_entry    = rd_ptr_r[i_head_stream];
  assign o_head_playable = playable_r[i_head_stream][entry_sel(rd_ptr_r[i_head_stream])];
  assign o_head_sym      = entry_r[i_head_stream][entry_sel(rd_ptr_r[i_head_stream])];

  // NORMAL FREES
  // A normal free leaves one cycle after its read request
  logic [PAGES_PER_SYM-1:0] normal_bit;
  logic                     normal_free_r;
  logic [       PAGE_W-1:0] normal_page_r;

  assign normal_bit = i_normal_free ? (PAGES_PER_SYM'(1) << i_normal_index) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normal_free_r <= 1'b0;
    end else begin
      normal_free_r <= i_normal_free;
    end
    normal_page_r <= i_normal_page;
  end

  // FREE SEQUENCER
  // Bulk releases (gate end, late symbol, flush) move one entry's release mask
  // at a time into the sequencer, lowest stream and entry first, which sends
  // one page per cycle left free by the normal frees.
  logic       [      STREAM_W-1:0] pick_stream;
  logic       [   CPW_ENTRY_W-1:0] pick_entry;
  logic                            pick_any;
  logic       [ PAGES_PER_SYM-1:0] seq_mask_r;
  page_list_t                      seq_pages_r;
  logic                            seq_move;
  logic                            seq_emit;
  logic       [CPW_PAGE_IDX_W-1:0] seq_pick;

  always_comb begin
    pick_any    = 1'b0;
    pick_stream = '0;
    pick_entry  = '0;
    for (int s = N_STREAM - 1; s >= 0; s--) begin
      for (int e = CPW_ENTRIES - 1; e >= 0; e--) begin
        if (release_r[s][e] != '0) begin
          pick_any    = 1'b1;
          pick_stream = STREAM_W'(s);
          pick_entry  = CPW_ENTRY_W'(e);
        end
      end
    end
  end

  assign seq_move = (seq_mask_r == '0) && pick_any;
  assign seq_emit = (seq_mask_r != '0) && !normal_free_r;

  always_comb begin
    seq_pick = '0;
    for (int b = PAGES_PER_SYM - 1; b >= 0; b--) begin
      if (seq_mask_r[b]) seq_pick = CPW_PAGE_IDX_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_mask_r <= '0;
    end else if (seq_move) begin
      seq_mask_r <= release_r[pick_stream][entry_sel(pick_entry)];
    end else if (seq_emit) begin
      seq_mask_r[seq_pick] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_move) begin
      seq_pages_r <= entry_r[pick_stream][entry_sel(pick_entry)].pages;
    end
  end

  logic              free_valid_r;
  logic [PAGE_W-1:0] free_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= normal_free_r || seq_emit;
    end
    free_page_r <= normal_free_r ? normal_page_r : seq_pages_r[seq_pick];
  end

  assign o_page_free_valid = free_valid_r;
  assign o_page_free       = free_page_r;

  // QUEUE STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      playable_r <= '0;
      held_r     <= '0;
      release_r  <= '0;
      rd_ptr_r   <= '0;
      wr_ptr_r   <= '0;
    end else begin
      for (int s = 0; s < N_STREAM; s++) begin
        logic stage3_playable;
        stage3_playable = playable_r[s][entry_sel(i_update_entry)];
        for (int e = 0; e < CPW_ENTRIES; e++) begin
          logic                     head3;
          logic [PAGES_PER_SYM-1:0] held_left;
          logic                     bulk;
          head3 = i_update && (i_update_stream == STREAM_W'(s)) && (i_update_entry == CPW_ENTRY_W'(e))
                  && playable_r[s][e];
          held_left = held_r[s][e] & ~(head3 ? normal_bit : '0);
          bulk = i_flush || (head3 && (i_update_gate_end || i_update_expired));
          if (play_fire && (play_stream == STREAM_W'(s)) && (wr_ptr_r[s] == CPW_ENTRY_W'(e))) begin
            playable_r[s][e] <= !play_drop;
            held_r[s][e]     <= (i_play.zero || play_late || play_drop) ? '0 : '1;
            release_r[s][e]  <= (!i_play.zero && (play_late || play_drop)) ? '1 : '0;
          end else begin
            if (i_flush || (head3 && i_update_expired)) begin
              playable_r[s][e] <= 1'b0;
            end
            held_r[s][e] <= bulk ? '0 : held_left;
            release_r[s][e] <= ((seq_move && (pick_stream == STREAM_W'(s)) && (pick_entry == CPW_ENTRY_W'(e)))
                                ? '0 : release_r[s][e]) | (bulk ? held_left : '0);
          end
        end
        if (play_fire && (play_stream == STREAM_W'(s)) && !play_drop) begin
          wr_ptr_r[s] <= next_entry(wr_ptr_r[s]);
        end
        if (i_flush) begin
          rd_ptr_r[s] <= wr_ptr_r[s];
        end else if (i_update && i_update_expired && (i_update_stream == STREAM_W'(s))
                     && stage3_playable) begin
          rd_ptr_r[s] <= next_entry(rd_ptr_r[s]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (play_fire) begin
      entry_r[play_stream][wr_ptr_r[play_stream]] <= '{
          t_start: i_play.t_start,
          cp_len: i_play.cp_len,
          gate_len: i_play.gate_len,
          last_tx: i_play.last_tx,
          zero: i_play.zero || play_late,
          win_len: i_play.win_len,
          pages: i_play.pages
      };
    end
  end

  // BUSY
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= (held_r != '0) || (release_r != '0) || (seq_mask_r != '0) || normal_free_r;
    end
  end

  assign o_busy = busy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_play_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_play_valid && !o_play_ready) |=> i_play_valid)
  else $error("tba_cpw: play offer withdrawn before it was taken");

  a_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    play_fire |-> (i_play.t_start[3:0] == 4'd0))
  else $error("tba_cpw: t_start %0d not on a 30.72 Msps sample", i_play.t_start);

  a_gate_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    play_fire |-> (32'(i_play.gate_len) <= 32'(i_play.cp_len) + NFFT))
  else $error("tba_cpw: gate longer than its symbol");

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_normal_free && ((held_r[i_update_stream][i_update_entry] & normal_bit) == '0)))
  else $error("tba_cpw: normal free of a page not held");

  for (genvar s = 0; s < N_STREAM; s++) begin : g_entry_range
    a_entry_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(rd_ptr_r[s]) < CPW_ENTRIES) && (32'(wr_ptr_r[s]) < CPW_ENTRIES))
    else $error("tba_cpw: stream %0d queue pointer beyond its entries", s);
  end
`endif

endmodule
