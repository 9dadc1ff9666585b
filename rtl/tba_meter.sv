// Power, peak and clip meters of N_CH antennas that share one pipeline, one sample per cycle.
module tba_meter
  import tba_pkg::*;
#(
    parameter int unsigned N_CH = 1,
    parameter int unsigned CH_W = (N_CH > 1) ? $clog2(N_CH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic    [CH_W-1:0] i_ch,
    input  logic               i_sof,         // frame marker: new window and settings
    input  cplx16_t            i_sample,
    input  logic    [     4:0] i_log2,
    input  logic    [    15:0] i_clip_level,
    input  logic    [N_CH-1:0] i_clr_peak,
    input  logic    [N_CH-1:0] i_clr_clip,
    output meter_t  [N_CH-1:0] o_meter,
    output logic               o_clip         // a clipped sample reached the counters
);

  localparam int unsigned LOG2_W = 5;
  localparam int unsigned LOG2_MAX = 16;
  localparam int unsigned COUNT_W = LOG2_MAX + 1;
  localparam int unsigned POWER_W = 48;
  localparam int unsigned MAG_W = 32;
  localparam int unsigned CLIP_W = 32;

  // SETTINGS TAKEN AT THE FRAME MARKER
  logic [N_CH-1:0]             seen_r;
  logic [N_CH-1:0][LOG2_W-1:0] log2_r;
  logic [N_CH-1:0][      15:0] clip_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r       <= '0;
      log2_r       <= '0;
      clip_level_r <= '0;
    end else begin
      for (int c = 0; c < N_CH; c++) begin
        if (i_valid && i_sof && i_ch == CH_W'(c)) begin
          seen_r[c]       <= 1'b1;
          log2_r[c]       <= i_log2;
          clip_level_r[c] <= i_clip_level;
        end
      end
    end
  end

  // PIPELINE
  typedef struct packed {
    logic            valid;
    logic [CH_W-1:0] ch;
    logic            sof;
  } tag_t;

  tag_t                    tag1_r;
  tag_t                    tag2_r;
  tag_t                    tag3_r;
  tag_t                    tag4_r;
  logic signed [     15:0] sample_i1_r;
  logic signed [     15:0] sample_q1_r;
  logic        [     16:0] abs_i2_r;
  logic        [     16:0] abs_q2_r;
  logic        [     15:0] level2;
  logic                    clip3_r;
  logic                    clip4_r;
  logic        [MAG_W-1:0] square_i2_r;
  logic        [MAG_W-1:0] square_q2_r;
  logic        [MAG_W-1:0] square_i3_r;
  logic        [MAG_W-1:0] square_q3_r;
  logic        [MAG_W-1:0] mag4_r;

  always_comb begin
    level2 = i_clip_level;
    for (int c = 0; c < N_CH; c++) begin
      if (tag2_r.ch == CH_W'(c) && seen_r[c]) begin
        level2 = clip_level_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag1_r <= '0;
      tag2_r <= '0;
      tag3_r <= '0;
      tag4_r <= '0;
    end else begin
      tag1_r <= '{valid: i_valid, ch: i_ch, sof: i_sof};
      tag2_r <= tag1_r;
      tag3_r <= tag2_r;
      tag4_r <= tag3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sample_i1_r <= i_sample.i;
    sample_q1_r <= i_sample.q;
    abs_i2_r <= sample_i1_r[15] ? 17'(-$signed({sample_i1_r[15], sample_i1_r})) : 17'(sample_i1_r);
    abs_q2_r <= sample_q1_r[15] ? 17'(-$signed({sample_q1_r[15], sample_q1_r})) : 17'(sample_q1_r);
    clip3_r <= (abs_i2_r >= 17'(level2)) || (abs_q2_r >= 17'(level2));
    clip4_r <= clip3_r;
    square_i2_r <= MAG_W'(sample_i1_r * sample_i1_r);
    square_q2_r <= MAG_W'(sample_q1_r * sample_q1_r);
    square_i3_r <= square_i2_r;
    square_q3_r <= square_q2_r;
    mag4_r <= square_i3_r + square_q3_r;
  end

  // ACCUMULATORS
  logic [   N_CH-1:0][POWER_W-1:0] acc_r;
  logic [   N_CH-1:0][COUNT_W-1:0] count_r;
  logic [   N_CH-1:0][POWER_W-1:0] power_r;
  logic [   N_CH-1:0][  MAG_W-1:0] peak_r;
  logic [   N_CH-1:0][ CLIP_W-1:0] clip_r;
  logic                            seen4;
  logic [ LOG2_W-1:0]              log2_4;
  logic [COUNT_W-1:0]              count4;
  logic [POWER_W-1:0]              acc4;
  logic [ LOG2_W-1:0]              log2_sel;
  logic [COUNT_W-1:0]              last_count;
  logic                            window_end;
  logic [  POWER_W:0]              acc_sum;
  logic                            clip_evt_r;

  always_comb begin
    seen4  = 1'b0;
    log2_4 = '0;
    count4 = '0;
    acc4   = '0;
    for (int c = 0; c < N_CH; c++) begin
      if (tag4_r.ch == CH_W'(c)) begin
        seen4  = seen_r[c];
        log2_4 = log2_r[c];
        count4 = count_r[c];
        acc4   = acc_r[c];
      end
    end
  end

  assign log2_sel = seen4 ? log2_4 : i_log2;
  assign last_count = (log2_sel >= LOG2_W'(LOG2_MAX)) ? COUNT_W'((1 << LOG2_MAX) - 1)
                                                      : COUNT_W'((1 << log2_sel) - 1);
  assign window_end = (tag4_r.sof ? '0 : count4) >= last_count;
  assign acc_sum = (tag4_r.sof ? '0 : {1'b0, acc4}) + (POWER_W + 1)'(mag4_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r      <= '0;
      count_r    <= '0;
      power_r    <= '0;
      peak_r     <= '0;
      clip_r     <= '0;
      clip_evt_r <= 1'b0;
    end else begin
      clip_evt_r <= tag4_r.valid && clip4_r;
      for (int c = 0; c < N_CH; c++) begin
        logic update;
        update = tag4_r.valid && tag4_r.ch == CH_W'(c);
        if (i_clr_peak[c]) begin
          peak_r[c] <= update ? mag4_r : '0;
        end else if (update && mag4_r > peak_r[c]) begin
          peak_r[c] <= mag4_r;
        end
        if (i_clr_clip[c]) begin
          clip_r[c] <= CLIP_W'(update && clip4_r);
        end else if (update && clip4_r && !(&clip_r[c])) begin
          clip_r[c] <= clip_r[c] + 1'b1;
        end
        // A frame marker starts a new window, and the unfinished one is dropped
        if (update) begin
          if (window_end) begin
            power_r[c] <= acc_sum[POWER_W-1:0];
            acc_r[c]   <= '0;
            count_r[c] <= '0;
          end else begin
            acc_r[c]   <= acc_sum[POWER_W-1:0];
            count_r[c] <= (tag4_r.sof ? '0 : count4) + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CH; c++) begin
      o_meter[c].power = power_r[c];
      o_meter[c].peak  = peak_r[c];
      o_meter[c].clip  = clip_r[c];
    end
  end

  assign o_clip = clip_evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (32'(i_ch) < N_CH))
  else $error("tba_meter: channel out of range");

  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag4_r.valid |-> !acc_sum[POWER_W])
  else $error("tba_meter: power accumulator wrapped");

  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tag4_r.valid && seen4) |-> (tag4_r.sof || count4 <= last_count))
  else $error("tba_meter: window count beyond its length");
`endif

endmodule
