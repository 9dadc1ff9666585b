// Entry order and frame checker bound into the stream FIFO.
module tba_fh_cdc_sva
  import tba_fh_pkg::*;
#(
    parameter int unsigned DEPTH = FH_FIFO_DEPTH
) (
    // stream side
    input logic     i_fh_clk,
    input logic     i_fh_rst_n,
    input logic     i_in_valid,  // input register
    input logic     i_in_last,
    input logic     i_wr_en,     // entry write port
    input fh_beat_t i_wr_beat,
    input logic     i_fh_run,    // write pointer not held this cycle

    // core side
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_rd_en,     // entry read into the output register
    input fh_beat_t i_rd_beat,
    input logic     i_core_run,  // read pointer not held this cycle
    input logic     i_valid,
    input fh_beat_t i_beat,
    input logic     i_ready
);

  localparam int unsigned SIZE = 4 * DEPTH;  // entries written and not yet read, all epochs

  typedef struct {
    fh_beat_t beat;
    int       frame;
    int       index;
    int       epoch;
  } entry_t;

  // STREAM SIDE
  // Each beat of the input register gets its frame number and its place in
  // the frame. A stream reset ends the frame in progress. Every hold of the
  // write pointer starts a new epoch, and every written entry is kept with
  // its tags and epoch until the core side reads it or drops its epoch.
  entry_t      entries        [SIZE];
  int unsigned tail = 0;
  int          in_frame = 0;
  int          in_index = 0;
  int          fh_epoch = 0;
  logic        fh_held = 1'b1;

  always @(posedge i_fh_clk) begin
    if (!i_fh_run && !fh_held) fh_epoch <= fh_epoch + 1;
    fh_held <= !i_fh_run;

    if (i_wr_en) begin
      entries[tail%SIZE] <= '{
          beat: i_wr_beat,
          frame: in_frame,
          index: in_index,
          epoch: fh_epoch
      };
      tail <= tail + 1;
    end

    if (!i_fh_rst_n) begin
      if (in_index != 0) in_frame <= in_frame + 1;
      in_index <= 0;
    end else if (i_in_valid) begin
      if (i_in_last) begin
        in_frame <= in_frame + 1;
        in_index <= 0;
      end else begin
        in_index <= in_index + 1;
      end
    end
  end

  // CORE SIDE
  // A hold of the read pointer drops every entry of an earlier epoch. A
  // read takes the oldest entry left, and the output register keeps its
  // tags until it is delivered.
  int unsigned head = 0;
  int unsigned fill;
  int unsigned fill_now;  // entries of the current epoch
  entry_t      oldest;
  fh_beat_t    out_beat;
  int          out_frame;
  int          out_index;
  logic        out_open;
  int          open_frame;
  int          open_index;

  always_comb begin
    fill     = tail - head;
    oldest   = entries[head%SIZE];
    fill_now = 0;
    for (int unsigned k = 0; k < SIZE; k++) begin
      if ((k < fill) && (entries[(head+k)%SIZE].epoch == fh_epoch)) fill_now++;
    end
  end

  always @(posedge i_clk) begin
    if (!i_core_run) begin
      int unsigned next;
      next = head;
      for (int unsigned k = 0; k < SIZE; k++) begin
        if ((next != tail) && (entries[next%SIZE].epoch != fh_epoch)) next++;
      end
      head <= next;
    end else if (i_rd_en && (fill != 0)) begin
      head      <= head + 1;
      out_beat  <= oldest.beat;
      out_frame <= oldest.frame;
      out_index <= oldest.index;
    end

    if (!i_rst_n) begin
      out_open <= 1'b0;
    end else if (i_valid && i_ready) begin
      if (i_beat.cut) begin
        out_open <= 1'b0;
      end else begin
        out_open   <= !i_beat.last;
        open_frame <= out_frame;
        open_index <= out_index;
      end
    end
  end

  // ENTRIES
  a_write_room :
  assert property (@(posedge i_fh_clk) disable iff (!i_fh_rst_n) i_wr_en |-> (fill_now < DEPTH))
  else $error("tba_fh_cdc: entry written over %0d unread ones", $sampled(fill_now));

  a_read_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (fill != 0))
  else $error("tba_fh_cdc: entry read with none written");

  a_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_en && (fill != 0) |-> (i_rd_beat == oldest.beat))
  else
    $error(
        "tba_fh_cdc: entry %0d of frame %0d read out of order or changed",
        $sampled(
            oldest.index
        ),
        $sampled(
            oldest.frame
        )
    );

  // DELIVERED FRAMES
  a_out_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_ready && !(i_beat.cut && !i_beat.user) |-> (i_beat == out_beat))
  else $error("tba_fh_cdc: delivered beat is not the entry read");

  a_cut_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_ready && i_beat.cut |->
                   !i_beat.sof && !i_beat.last && (i_beat.keep == '0) && (i_beat.data == '0))
  else $error("tba_fh_cdc: cut mark with beat fields set");

  a_reset_mark_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_ready && i_beat.cut && !i_beat.user |-> out_open)
  else $error("tba_fh_cdc: reset mark outside a frame");

  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_ready && !i_beat.cut && i_beat.sof |->
                   !out_open && (out_index == 0))
  else
    $error(
        "tba_fh_cdc: frame start inside a frame or on beat %0d of its frame", $sampled(out_index)
    );

  a_next_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_ready && !i_beat.cut && !i_beat.sof |->
                   out_open && (out_frame == open_frame) && (out_index == open_index + 1))
  else
    $error(
        "tba_fh_cdc: beat %0d of frame %0d does not follow beat %0d of frame %0d",
        $sampled(
            out_index
        ),
        $sampled(
            out_frame
        ),
        $sampled(
            open_index
        ),
        $sampled(
            open_frame
        )
    );

  a_out_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_valid)
  else $error("tba_fh_cdc: output valid in reset");

endmodule
