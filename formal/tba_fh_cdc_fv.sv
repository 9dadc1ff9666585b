// Formal harness of the stream FIFO at four entries under two free clocks and both resets.
module tba_fh_cdc_fv
  import tba_fh_pkg::*;
(
    input logic                 i_gclk,
    input logic                 i_fh_tick,    // the stream clock rises with the next global edge
    input logic                 i_core_tick,  // the core clock rises with the next global edge
    input logic                 i_fh_rst_n,
    input logic                 i_rst_n,
    input logic                 i_tvalid,
    input logic [FH_DATA_W-1:0] i_tdata,
    input logic [FH_KEEP_W-1:0] i_tkeep,
    input logic                 i_tlast,
    input logic                 i_tuser,
    input logic                 i_ready,
    input logic                 i_pick        // track the entry written at this edge
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned RESET_MIN = 8;  // edges of each clock while a later reset is asserted
  localparam int unsigned TICKET_W = 4;
  localparam int unsigned TAG_W = 8;

  typedef logic [TICKET_W-1:0] ticket_t;
  typedef logic [TAG_W-1:0] tag_t;

  // CLOCKS
  // Every register here runs on the global clock. Each unit clock is the
  // global clock gated by a level taken at the falling edge, so a unit edge
  // falls on a global edge and both sample the same values.
  logic fh_tick_r;
  logic core_tick_r;
  logic fh_clk;
  logic clk;

  always_ff @(negedge i_gclk) begin
    fh_tick_r   <= i_fh_tick;
    core_tick_r <= i_core_tick;
  end

  assign fh_clk = i_gclk & fh_tick_r;
  assign clk    = i_gclk & core_tick_r;

`ifdef FV_CORE_FASTER
  // The core clock (491.52 MHz) is faster than the stream clock (at most
  // 402.84 MHz): between two stream edges there is a core edge, possibly
  // together with the second one.
  logic core_seen_r = 1'b1;

  always_ff @(posedge i_gclk) begin
    if (fh_tick_r) begin
      core_seen_r <= 1'b0;
    end else if (core_tick_r) begin
      core_seen_r <= 1'b1;
    end
  end

  always_comb begin
    if (fh_tick_r && !core_seen_r) assume (core_tick_r);
  end
`endif

  // RESETS
  // Both resets start asserted and may end after one edge of each clock,
  // since the state then is the one any longer first reset leaves. Every
  // later reset lasts RESET_MIN edges of both clocks or more.
  logic       fh_rst_n_r = 1'b0;
  logic       rst_n_r = 1'b0;
  logic [3:0] fh_rst_fh_cnt = '0;
  logic [3:0] fh_rst_core_cnt = '0;
  logic [3:0] rst_fh_cnt = '0;
  logic [3:0] rst_core_cnt = '0;
  logic       fh_rst_long;
  logic       rst_long;
  logic       live_r = 1'b0;  // both sides came out of their first reset
  logic       fh_first_r = 1'b1;  // the stream reset has not ended yet
  logic       rst_first_r = 1'b1;

  function automatic logic [3:0] count_up(logic [3:0] value, logic step);
    return (step && (value != 4'(RESET_MIN))) ? value + 1'b1 : value;
  endfunction

  assign fh_rst_long = fh_first_r ? (fh_rst_fh_cnt != '0) && (fh_rst_core_cnt != '0)
      : (fh_rst_fh_cnt == 4'(RESET_MIN)) && (fh_rst_core_cnt == 4'(RESET_MIN));
  assign rst_long = rst_first_r ? (rst_fh_cnt != '0) && (rst_core_cnt != '0)
      : (rst_fh_cnt == 4'(RESET_MIN)) && (rst_core_cnt == 4'(RESET_MIN));

  always_ff @(posedge i_gclk) begin
    fh_rst_n_r <= i_fh_rst_n;
    rst_n_r    <= i_rst_n;
    if (fh_rst_n_r) begin
      fh_rst_fh_cnt   <= '0;
      fh_rst_core_cnt <= '0;
    end else begin
      fh_rst_fh_cnt   <= count_up(fh_rst_fh_cnt, fh_tick_r);
      fh_rst_core_cnt <= count_up(fh_rst_core_cnt, core_tick_r);
    end
    if (rst_n_r) begin
      rst_fh_cnt   <= '0;
      rst_core_cnt <= '0;
    end else begin
      rst_fh_cnt   <= count_up(rst_fh_cnt, fh_tick_r);
      rst_core_cnt <= count_up(rst_core_cnt, core_tick_r);
    end
    if (fh_rst_n_r && rst_n_r) live_r <= 1'b1;
    if (fh_rst_n_r) fh_first_r <= 1'b0;
    if (rst_n_r) rst_first_r <= 1'b0;
  end

  always_comb begin
    if (!fh_rst_n_r && i_fh_rst_n) assume (fh_rst_long);
    if (!rst_n_r && i_rst_n) assume (rst_long);
  end

  // STREAM
  // Beats carry their own tags, since the FIFO never looks at the data:
  // byte 0 is the beat's place in its frame, byte 1 the frame's number, and
  // bits 16 to 25 repeat TLAST, TUSER and TKEEP. Bits 26 and up are free.
  tag_t in_frame_r;
  tag_t in_beat_r;

  always_comb begin
    assume (i_tdata[7:0] == in_beat_r);
    assume (i_tdata[15:8] == in_frame_r);
    assume (i_tdata[16] == i_tlast);
    assume (i_tdata[17] == i_tuser);
    assume (i_tdata[25:18] == i_tkeep);
  end

  // A stream reset ends the frame in progress, as it resets the MAC
  always_ff @(posedge i_gclk) begin
    if (fh_tick_r) begin
      if (!fh_rst_n_r) begin
        if (in_beat_r != '0) begin
          in_frame_r <= in_frame_r + 1'b1;
          in_beat_r  <= '0;
        end
      end else if (i_tvalid) begin
        if (i_tlast) begin
          in_frame_r <= in_frame_r + 1'b1;
          in_beat_r  <= '0;
        end else begin
          in_beat_r <= in_beat_r + 1'b1;
        end
      end
    end
  end

  // UNIT
  logic     valid;
  fh_beat_t beat;
  logic     running;

  tba_fh_cdc #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_fh_clk  (fh_clk),
      .i_fh_rst_n(fh_rst_n_r),
      .i_tvalid  (i_tvalid),
      .i_tdata   (i_tdata),
      .i_tkeep   (i_tkeep),
      .i_tlast   (i_tlast),
      .i_tuser   (i_tuser),
      .i_clk     (clk),
      .i_rst_n   (rst_n_r),
      .o_valid   (valid),
      .o_beat    (beat),
      .i_ready   (i_ready),
      .o_running (running)
  );

  // EVENTS AT THE NEXT GLOBAL EDGE
  // Writes and reads of the entries are taken from the wrapper's ports and
  // the read enable. A side holds its pointer at zero while it is stopped.
  logic     write;
  fh_beat_t write_beat;
  logic     read;
  logic     take;
  logic     own_mark;  // the core side's reset mark, never an entry
  logic     fh_hold;
  logic     core_hold;
  tag_t     beat_no;
  tag_t     frame_no;

  assign write      = fh_tick_r && u_dut.u_entries.i_wr_en;
  assign write_beat = fh_beat_t'(u_dut.u_entries.i_wr_data);
  assign read       = core_tick_r && rst_n_r && u_dut.rd_en;
  assign take       = core_tick_r && rst_n_r && valid && i_ready;
  assign own_mark   = beat.cut && !beat.user;
  assign fh_hold    = fh_tick_r && !u_dut.fh_run_nxt;
  assign core_hold  = core_tick_r && !u_dut.core_run_nxt;
  assign beat_no    = beat.data[7:0];
  assign frame_no   = beat.data[15:8];

  // TICKETS
  // Each entry gets the number of entries written before it since the
  // stream side last held its pointer, and each read the number of entries
  // read since the core side last held its own. The two agree once both
  // sides have held and run again (mixed_r low), and then every read must
  // find its entry. An entry written at a free moment is tracked to the
  // output with its ticket and contents. A hold of either side drops it
  // unless it already sits in the output register.
  ticket_t  wr_cnt_r;
  ticket_t  rd_cnt_r;
  logic     mixed_r = 1'b1;
  logic     fh_held_r = 1'b0;
  logic     core_held_r = 1'b0;
  logic     track_r = 1'b0;
  logic     track_out_r;  // the tracked entry is in the output register
  ticket_t  track_ticket_r;
  fh_beat_t track_beat_r;

  always_ff @(posedge i_gclk) begin
    if (fh_hold) begin
      wr_cnt_r <= '0;
    end else if (write) begin
      wr_cnt_r <= wr_cnt_r + 1'b1;
    end
    if (core_hold) begin
      rd_cnt_r <= '0;
    end else if (read) begin
      rd_cnt_r <= rd_cnt_r + 1'b1;
    end

    if (fh_hold || core_hold) begin
      mixed_r     <= 1'b1;
      fh_held_r   <= (mixed_r && fh_held_r) || fh_hold;
      core_held_r <= (mixed_r && core_held_r) || core_hold;
    end else if (fh_held_r && core_held_r && u_dut.fh_run_nxt && u_dut.core_run_nxt) begin
      mixed_r <= 1'b0;
    end

    if (!track_r) begin
      if (write && !fh_hold && i_pick) begin
        track_r        <= 1'b1;
        track_out_r    <= 1'b0;
        track_ticket_r <= wr_cnt_r;
        track_beat_r   <= write_beat;
      end
    end else if (take && track_out_r) begin
      track_r <= 1'b0;
    end else if ((fh_hold || core_hold) && !track_out_r) begin
      track_r <= 1'b0;
    end else if (read && (rd_cnt_r == track_ticket_r)) begin
      track_out_r <= 1'b1;
    end
  end

  // OUTPUT FRAMES
  // Delivered items must form whole frames: a first beat outside a frame,
  // each later beat the next one of the same stream frame, and a frame left
  // unfinished closed by a cut mark.
  logic     out_open_r;
  tag_t     out_frame_r;
  tag_t     out_beat_r;
  logic     stall_r;
  fh_beat_t stall_beat_r;

  always_ff @(posedge i_gclk) begin
    if (core_tick_r) begin
      if (!rst_n_r) begin
        out_open_r <= 1'b0;
      end else if (take) begin
        if (beat.cut) begin
          out_open_r <= 1'b0;
        end else begin
          out_open_r  <= !beat.last;
          out_frame_r <= frame_no;
          out_beat_r  <= beat_no;
        end
      end
      stall_r      <= rst_n_r && valid && !i_ready;
      stall_beat_r <= beat;
    end
  end

  // PROPERTIES
  always_ff @(posedge i_gclk) begin
    if (live_r) begin
      if (take) begin
        p_cut_empty :
        assert (!beat.cut || (!beat.sof && !beat.last && (beat.keep == '0) && (beat.data == '0)));
        p_reset_mark_open : assert (!own_mark || out_open_r);
        p_first_beat : assert (beat.cut || !beat.sof || (!out_open_r && (beat_no == '0)));
        p_next_beat :
        assert (beat.cut || beat.sof ||
                (out_open_r && (frame_no == out_frame_r) && (beat_no == out_beat_r + 1'b1)));
        p_beat_fields :
        assert (beat.cut || ((beat.last == beat.data[16]) && (beat.user == beat.data[17]) &&
                             (beat.keep == beat.data[25:18])));
        p_entry_order : assert (!(track_r && track_out_r) || (beat == track_beat_r));
      end
      if (write && !mixed_r) begin
        p_write_room : assert (ticket_t'(wr_cnt_r - rd_cnt_r) < ticket_t'(DEPTH));
      end
      if (read && !mixed_r) begin
        p_read_filled : assert (rd_cnt_r != wr_cnt_r);
      end
      if (core_tick_r && stall_r && rst_n_r) begin
        p_out_stable : assert (valid && (beat == stall_beat_r));
      end
    end
  end

`ifdef FV_CORE_FASTER
  // RUN AFTER RESETS
  // Both sides run once 8 cycles of each clock have passed since the later
  // of the two resets ended.
  logic [3:0] up_fh_cnt = '0;
  logic [3:0] up_core_cnt = '0;

  always_ff @(posedge i_gclk) begin
    if (!fh_rst_n_r || !rst_n_r) begin
      up_fh_cnt   <= '0;
      up_core_cnt <= '0;
    end else begin
      if (fh_tick_r && (up_fh_cnt != 4'd8)) up_fh_cnt <= up_fh_cnt + 1'b1;
      if (core_tick_r && (up_core_cnt != 4'd8)) up_core_cnt <= up_core_cnt + 1'b1;
    end
  end

  always_comb begin
    if (live_r && fh_rst_n_r && rst_n_r && (up_fh_cnt == 4'd8) && (up_core_cnt == 4'd8)) begin
      p_run_in_time : assert (u_dut.fh_run_nxt && u_dut.core_run_nxt);
    end
  end
`endif

  // REACHABILITY
  logic fh_reset_seen_r = 1'b0;  // a stream reset after the first one

  always_ff @(posedge i_gclk) begin
    if (live_r && !fh_rst_n_r) fh_reset_seen_r <= 1'b1;
  end

  always_ff @(posedge i_gclk) begin
    if (live_r) begin
      c_entry : cover (take && track_r && track_out_r);
      c_full :
      cover (write && !mixed_r && (ticket_t'(wr_cnt_r - rd_cnt_r) == ticket_t'(DEPTH - 1)));
      c_overflow_cut : cover (take && beat.cut && beat.user && out_open_r);
      c_reset_cut : cover (take && own_mark);
      c_after_reset : cover (take && track_r && track_out_r && fh_reset_seen_r);
    end
  end

  always_comb begin
    if (live_r) begin
      p_out_reset : assert (rst_n_r || !valid);
      p_track_ahead :
      assert (!track_r || mixed_r || track_out_r ||
              (ticket_t'(track_ticket_r - rd_cnt_r) < ticket_t'(wr_cnt_r - rd_cnt_r)));
    end
  end

endmodule
