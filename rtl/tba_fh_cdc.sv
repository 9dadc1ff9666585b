// Stream FIFO from the stream clock to the core clock, with frame marks and the two resets joined.
module tba_fh_cdc
  import tba_fh_pkg::*;
#(
    parameter int unsigned DEPTH = FH_FIFO_DEPTH
) (
    input  logic                     i_fh_clk,
    input  logic                     i_fh_rst_n,
    input  logic                     i_tvalid,
    input  logic     [FH_DATA_W-1:0] i_tdata,
    input  logic     [FH_KEEP_W-1:0] i_tkeep,
    input  logic                     i_tlast,
    input  logic                     i_tuser,
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output logic                     o_valid,
    output fh_beat_t                 o_beat,
    input  logic                     i_ready,
    output logic                     o_running
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned BEAT_W = $bits(fh_beat_t);
  // Pointers cross with one stage more than the up levels, so a side
  // always sees the other side stop before it sees that side's pointer
  // jump back to zero.
  localparam int unsigned PTR_STAGES = FH_SYNC_STAGES + 1;
  localparam logic [PTR_W-1:0] FULL_FLIP = {2'b11, {(PTR_W - 2) {1'b0}}};

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t gray_of(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t bin_of(ptr_t gray);
    ptr_t bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Cut mark, user 1 for an overflow and 0 after a stream reset
  function automatic fh_beat_t cut_mark(logic user);
    fh_beat_t beat;
    beat      = '0;
    beat.cut  = 1'b1;
    beat.user = user;
    return beat;
  endfunction

  // LEVELS AND POINTERS THAT CROSS
  // Each side tells whether it is up and echoes the other side's up level
  // as it last sampled it. A side holds its pointer at zero in the same
  // edge as its echo shows the other side down.
  logic                 fh_up_r;
  logic                 fh_echo_r;
  ptr_t                 wr_gray_r;
  logic                 core_up_r;
  logic                 core_echo_r;
  ptr_t                 rd_gray_r;

  // STREAM SIDE

  // INPUT REGISTER
  logic                 in_valid_r;
  logic [FH_DATA_W-1:0] in_data_r;
  logic [FH_KEEP_W-1:0] in_keep_r;
  logic                 in_last_r;
  logic                 in_user_r;

  always_ff @(posedge i_fh_clk) begin
    if (!i_fh_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_tvalid;
    end
  end

  always_ff @(posedge i_fh_clk) begin
    if (i_tvalid) begin
      in_data_r <= i_tdata;
      in_keep_r <= i_tkeep;
      in_last_r <= i_tlast;
      in_user_r <= i_tuser;
    end
  end

  // RUN HANDSHAKE
  // After its own reset the stream side comes up a cycle after the core
  // side's echo shows it down, by when the read pointer it sees is the
  // cleared one. It writes while both sides are up.
  logic fh_run_nxt;
  logic core_up_fh;
  logic core_echo_fh;
  logic core_echo_low_r;
  ptr_t rd_gray_fh;

  tba_sync #(
      .WIDTH      (1),
      .STAGES     (FH_SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_core_up_sync (
      .i_clk  (i_fh_clk),
      .i_rst_n(i_fh_rst_n),
      .i_d    (core_up_r),
      .o_q    (core_up_fh)
  );

  // Reset high, so only an echo sampled after the stream reset counts
  tba_sync #(
      .WIDTH      (1),
      .STAGES     (FH_SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_core_echo_sync (
      .i_clk  (i_fh_clk),
      .i_rst_n(i_fh_rst_n),
      .i_d    (core_echo_r),
      .o_q    (core_echo_fh)
  );

  tba_sync #(
      .WIDTH (PTR_W),
      .STAGES(PTR_STAGES)
  ) u_rd_ptr_sync (
      .i_clk  (i_fh_clk),
      .i_rst_n(i_fh_rst_n),
      .i_d    (rd_gray_r),
      .o_q    (rd_gray_fh)
  );

  assign fh_run_nxt = i_fh_rst_n && fh_up_r && core_up_fh;

  always_ff @(posedge i_fh_clk) begin
    if (!i_fh_rst_n) begin
      fh_up_r         <= 1'b0;
      fh_echo_r       <= 1'b0;
      core_echo_low_r <= 1'b0;
    end else begin
      fh_up_r         <= fh_up_r || core_echo_low_r;
      fh_echo_r       <= core_up_fh;
      core_echo_low_r <= !core_echo_fh;
    end
  end

  // FRAME TRACKING AND WRITE
  logic     at_sof_r;  // the next beat starts a frame
  logic     taking_r;  // the frame in progress is written
  logic     mark_r;  // an overflow mark waits for room
  logic     taking_nxt;
  logic     mark_nxt;
  logic     wr_beat;
  logic     wr_mark;
  logic     wr_en;
  logic     full;
  ptr_t     wr_ptr_r;
  fh_beat_t wr_data;

  assign full = (wr_gray_r == (rd_gray_fh ^ FULL_FLIP));

  // A beat that finds the FIFO full ends the frame's intake, and no later
  // frame starts before the mark is written.
  always_comb begin
    wr_beat    = 1'b0;
    taking_nxt = taking_r;
    mark_nxt   = mark_r;

    if (in_valid_r) begin
      if (at_sof_r) begin
        taking_nxt = 1'b0;
        if (fh_run_nxt && !mark_r) begin
          if (full) begin
            mark_nxt = 1'b1;
          end else begin
            wr_beat    = 1'b1;
            taking_nxt = !in_last_r;
          end
        end
      end else if (taking_r) begin
        if (full) begin
          taking_nxt = 1'b0;
          mark_nxt   = 1'b1;
        end else begin
          wr_beat    = 1'b1;
          taking_nxt = !in_last_r;
        end
      end
    end

    wr_mark = mark_r && !full;
    if (wr_mark) begin
      mark_nxt = 1'b0;
    end

    if (!fh_run_nxt) begin
      wr_beat    = 1'b0;
      wr_mark    = 1'b0;
      taking_nxt = 1'b0;
      mark_nxt   = 1'b0;
    end
  end

  assign wr_en = wr_beat || wr_mark;

  always_comb begin
    if (wr_mark) begin
      wr_data = cut_mark(1'b1);
    end else begin
      wr_data      = '0;
      wr_data.sof  = at_sof_r;
      wr_data.last = in_last_r;
      wr_data.user = in_user_r;
      wr_data.keep = in_keep_r;
      wr_data.data = in_data_r;
    end
  end

  always_ff @(posedge i_fh_clk) begin
    if (!i_fh_rst_n) begin
      at_sof_r <= 1'b1;
      taking_r <= 1'b0;
      mark_r   <= 1'b0;
    end else begin
      if (in_valid_r) begin
        at_sof_r <= in_last_r;
      end
      taking_r <= taking_nxt;
      mark_r   <= mark_nxt;
    end
  end

  // WRITE POINTER
  always_ff @(posedge i_fh_clk) begin
    if (!i_fh_rst_n || !fh_run_nxt) begin
      wr_ptr_r  <= '0;
      wr_gray_r <= '0;
    end else if (wr_en) begin
      wr_ptr_r  <= wr_ptr_r + 1'b1;
      wr_gray_r <= gray_of(wr_ptr_r + 1'b1);
    end
  end

  // ENTRIES
  ptr_t                  rd_ptr_r;
  logic     [BEAT_W-1:0] rd_word;
  fh_beat_t              rd_beat;

  tba_ram_2c #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_entries (
      .i_wr_clk (i_fh_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ptr_r[ADDR_W-1:0]),
      .i_wr_data(wr_data),
      .i_rd_addr(rd_ptr_r[ADDR_W-1:0]),
      .o_rd_data(rd_word)
  );

  assign rd_beat = fh_beat_t'(rd_word);

  // CORE SIDE

  // RUN HANDSHAKE
  // After its own reset the core side comes up a cycle after the stream
  // side's echo shows it down, by when the write pointer it sees is the
  // cleared one. It reads while both sides are up.
  logic core_run_r;
  logic core_run_nxt;
  logic fh_up_core;
  logic fh_echo_core;
  logic fh_echo_low_r;
  ptr_t wr_gray_core;

  tba_sync #(
      .WIDTH      (1),
      .STAGES     (FH_SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_fh_up_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fh_up_r),
      .o_q    (fh_up_core)
  );

  // Reset high, so only an echo sampled after the core reset counts
  tba_sync #(
      .WIDTH      (1),
      .STAGES     (FH_SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_fh_echo_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fh_echo_r),
      .o_q    (fh_echo_core)
  );

  tba_sync #(
      .WIDTH (PTR_W),
      .STAGES(PTR_STAGES)
  ) u_wr_ptr_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (wr_gray_r),
      .o_q    (wr_gray_core)
  );

  assign core_run_nxt = i_rst_n && core_up_r && fh_up_core;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_up_r <= 1'b0;
      core_echo_r <= 1'b0;
      core_run_r <= 1'b0;
      fh_echo_low_r <= 1'b0;
    end else begin
      core_up_r <= core_up_r || fh_echo_low_r;
      core_echo_r <= fh_up_core;
      core_run_r <= core_run_nxt;
      fh_echo_low_r <= !fh_echo_core;
    end
  end

  // READ AND OUTPUT REGISTER
  // A stream reset inside a frame that has gone out leaves that frame
  // unfinished, so one reset mark follows it before anything else.
  logic     out_valid_r;
  fh_beat_t out_beat_r;
  logic     in_frame_r;  // a frame's first beat has gone out, its end not yet
  logic     cut_pend_r;
  logic     out_free;
  logic     empty;
  logic     rd_en;
  logic     cut_load;

  assign empty    = (rd_gray_r == wr_gray_core);
  assign out_free = !out_valid_r || i_ready;
  assign rd_en    = core_run_r && core_run_nxt && !empty && out_free && !cut_pend_r;
  assign cut_load = cut_pend_r && out_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      in_frame_r  <= 1'b0;
      cut_pend_r  <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_r <= rd_en || cut_load;
      end
      if (cut_load) begin
        in_frame_r <= 1'b0;
        cut_pend_r <= 1'b0;
      end else if (rd_en) begin
        if (rd_beat.cut || rd_beat.last) begin
          in_frame_r <= 1'b0;
        end else if (rd_beat.sof) begin
          in_frame_r <= 1'b1;
        end
      end else if (core_run_r && !core_run_nxt && in_frame_r) begin
        cut_pend_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      out_beat_r <= rd_beat;
    end else if (cut_load) begin
      out_beat_r <= cut_mark(1'b0);
    end
  end

  // READ POINTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !core_run_nxt) begin
      rd_ptr_r  <= '0;
      rd_gray_r <= '0;
    end else if (rd_en) begin
      rd_ptr_r  <= rd_ptr_r + 1'b1;
      rd_gray_r <= gray_of(rd_ptr_r + 1'b1);
    end
  end

  assign o_valid   = out_valid_r && i_rst_n;
  assign o_beat    = out_beat_r;
  assign o_running = core_run_r && fh_echo_core;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((DEPTH >= 4) && (DEPTH == (1 << ADDR_W)))
    else $fatal(1, "tba_fh_cdc: depth %0d is not a power of two of at least 4", DEPTH);
  end

  // Occupancy as each side sees it never passes the depth
  ptr_t fh_used;
  ptr_t core_used;

  assign fh_used   = wr_ptr_r - bin_of(rd_gray_fh);
  assign core_used = bin_of(wr_gray_core) - rd_ptr_r;

  a_write_not_full :
  assert property (@(posedge i_fh_clk) disable iff (!i_fh_rst_n) wr_en |-> !full)
  else $error("tba_fh_cdc: write into a full FIFO");

  a_fh_used :
  assert property (@(posedge i_fh_clk) disable iff (!i_fh_rst_n)
                   fh_run_nxt |-> (32'(fh_used) <= DEPTH))
  else $error("tba_fh_cdc: stream side sees %0d entries", $sampled(fh_used));

  a_wr_gray_step :
  assert property (@(posedge i_fh_clk) disable iff (!i_fh_rst_n) fh_run_nxt |=> $onehot0(
      wr_gray_r ^ $past(wr_gray_r)
  ))
  else $error("tba_fh_cdc: write pointer moved by more than one gray step");

  a_mark_alone :
  assert property (@(posedge i_fh_clk) disable iff (!i_fh_rst_n) !(wr_beat && wr_mark))
  else $error("tba_fh_cdc: beat and mark written together");

  a_wr_stopped :
  assert property (@(posedge i_fh_clk) disable iff (!i_fh_rst_n) !fh_run_nxt |=> (wr_ptr_r == '0))
  else $error("tba_fh_cdc: write pointer off zero while the stream side is stopped");

  a_read_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> !empty)
  else $error("tba_fh_cdc: read from an empty FIFO");

  a_core_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   core_run_r && core_run_nxt |-> (32'(core_used) <= DEPTH))
  else $error("tba_fh_cdc: core side sees %0d entries", $sampled(core_used));

  a_rd_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !core_run_r |-> (rd_ptr_r == '0))
  else $error("tba_fh_cdc: read pointer off zero while the core side is stopped");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_beat
  ))
  else $error("tba_fh_cdc: output beat changed before it was taken");

  a_frame_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_en && !rd_beat.cut && !rd_beat.sof |-> in_frame_r)
  else $error("tba_fh_cdc: a beat inside a frame without its first beat");

  a_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_en && !rd_beat.cut && rd_beat.sof |-> !in_frame_r)
  else $error("tba_fh_cdc: a frame start inside a frame");

  a_cut_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_load |=> !cut_pend_r)
  else $error("tba_fh_cdc: reset mark sent twice");
`endif

endmodule
