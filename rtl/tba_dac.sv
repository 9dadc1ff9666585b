// DAC port formatting of the four antennas with power, peak and clip meters.
module tba_dac
  import tba_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // The frame bank is shared by all units and only the meter fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ant_beat_t                   i_beat,
    output logic                        o_dac_valid,
    output logic      [N_ANT-1:0][31:0] o_dac_iq,
    output meter_t    [N_ANT-1:0]       o_meter,
    input  logic      [N_ANT-1:0]       i_meter_clr_peak,
    input  logic      [N_ANT-1:0]       i_meter_clr_clip,
    output evt_t                        o_evt
);

  localparam int unsigned LOG2_W = 5;
  localparam int unsigned LOG2_MAX = 16;
  localparam int unsigned COUNT_W = LOG2_MAX + 1;
  localparam int unsigned POWER_W = 48;
  localparam int unsigned MAG_W = 32;
  localparam int unsigned CLIP_W = 32;

  logic [1:0] ant;

  assign ant = i_beat.ant;

  // FRAME BANK FIELDS
  logic [N_ANT-1:0]             seen_r;
  logic [N_ANT-1:0][LOG2_W-1:0] log2_r;
  logic [N_ANT-1:0][      15:0] clip_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r       <= '0;
      log2_r       <= '0;
      clip_level_r <= '0;
    end else if (i_beat.valid && i_beat.sof) begin
      seen_r[ant]       <= 1'b1;
      log2_r[ant]       <= i_cfg.meter_log2;
      clip_level_r[ant] <= i_cfg.clip_level;
    end
  end

  // PORT SLOTS
  // Antennas 0 to 2 wait for antenna 3 of the same sample, and all four leave
  // together two cycles after antenna 3 arrived.
  logic [N_ANT-2:0]       held_valid_r;
  logic [N_ANT-2:0][31:0] held_iq_r;
  logic [N_ANT-2:0]       held_gate_r;
  logic                   group_done;
  logic                   stage_valid_r;
  logic [N_ANT-1:0][31:0] stage_iq_r;
  logic [N_ANT-1:0]       stage_gate_r;
  logic                   port_valid_r;
  logic [N_ANT-1:0][31:0] port_iq_r;

  assign group_done = i_beat.valid && ant == 2'd3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r  <= '0;
      stage_valid_r <= 1'b0;
      port_valid_r  <= 1'b0;
    end else begin
      if (!i_beat.valid || group_done) begin
        held_valid_r <= '0;
      end else if (ant == 2'd0) begin
        held_valid_r <= 3'b001;
      end else if (ant == 2'd1) begin
        held_valid_r[1] <= held_valid_r[0];
      end else begin
        held_valid_r[2] <= held_valid_r[1];
      end
      stage_valid_r <= group_done && (&held_valid_r);
      port_valid_r  <= stage_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < N_ANT - 1; a++) begin
      if (i_beat.valid && ant == 2'(a)) begin
        held_iq_r[a]   <= i_beat.iq;
        held_gate_r[a] <= i_beat.gate;
      end
    end
    if (group_done) begin
      stage_iq_r   <= {i_beat.iq, held_iq_r};
      stage_gate_r <= {i_beat.gate, held_gate_r};
    end
    for (int a = 0; a < N_ANT; a++) begin
      port_iq_r[a] <= stage_gate_r[a] ? stage_iq_r[a] : '0;
    end
  end

  assign o_dac_valid = port_valid_r;
  assign o_dac_iq = port_iq_r;

  // METER PIPELINE
  typedef struct packed {
    logic       valid;
    logic [1:0] ant;
    logic       sof;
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

  assign level2 = seen_r[tag2_r.ant] ? clip_level_r[tag2_r.ant] : i_cfg.clip_level;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag1_r <= '0;
      tag2_r <= '0;
      tag3_r <= '0;
      tag4_r <= '0;
    end else begin
      tag1_r <= '{valid: i_beat.valid, ant: ant, sof: i_beat.sof};
      tag2_r <= tag1_r;
      tag3_r <= tag2_r;
      tag4_r <= tag3_r;
    end
  end

  // The meters see the sample as it leaves the port, zero while no gate is open
  always_ff @(posedge i_clk) begin
    sample_i1_r <= i_beat.gate ? i_beat.iq.i : '0;
    sample_q1_r <= i_beat.gate ? i_beat.iq.q : '0;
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
  logic [  N_ANT-1:0][POWER_W-1:0] acc_r;
  logic [  N_ANT-1:0][COUNT_W-1:0] count_r;
  logic [  N_ANT-1:0][POWER_W-1:0] power_r;
  logic [  N_ANT-1:0][  MAG_W-1:0] peak_r;
  logic [  N_ANT-1:0][ CLIP_W-1:0] clip_r;
  logic [        1:0]              mant;
  logic [ LOG2_W-1:0]              log2_sel;
  logic [COUNT_W-1:0]              last_count;
  logic                            window_end;
  logic [  POWER_W:0]              acc_sum;
  logic                            sat_r;

  assign mant = tag4_r.ant;
  assign log2_sel = seen_r[mant] ? log2_r[mant] : i_cfg.meter_log2;
  assign last_count = (log2_sel >= LOG2_W'(LOG2_MAX)) ? COUNT_W'((1 << LOG2_MAX) - 1)
                                                      : COUNT_W'((1 << log2_sel) - 1);
  assign window_end = (tag4_r.sof ? '0 : count_r[mant]) >= last_count;
  assign acc_sum = (tag4_r.sof ? '0 : {1'b0, acc_r[mant]}) + (POWER_W + 1)'(mag4_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      count_r <= '0;
      power_r <= '0;
      peak_r  <= '0;
      clip_r  <= '0;
      sat_r   <= 1'b0;
    end else begin
      sat_r <= tag4_r.valid && clip4_r;
      for (int a = 0; a < N_ANT; a++) begin
        logic update;
        update = tag4_r.valid && mant == 2'(a);
        if (i_meter_clr_peak[a]) begin
          peak_r[a] <= update ? mag4_r : '0;
        end else if (update && mag4_r > peak_r[a]) begin
          peak_r[a] <= mag4_r;
        end
        if (i_meter_clr_clip[a]) begin
          clip_r[a] <= CLIP_W'(update && clip4_r);
        end else if (update && clip4_r && !(&clip_r[a])) begin
          clip_r[a] <= clip_r[a] + 1'b1;
        end
      end
      // A frame marker starts a new window, and the unfinished one is dropped
      if (tag4_r.valid) begin
        if (window_end) begin
          power_r[mant] <= acc_sum[POWER_W-1:0];
          acc_r[mant]   <= '0;
          count_r[mant] <= '0;
        end else begin
          acc_r[mant]   <= acc_sum[POWER_W-1:0];
          count_r[mant] <= (tag4_r.sof ? '0 : count_r[mant]) + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < N_ANT; a++) begin
      o_meter[a].power = power_r[a];
      o_meter[a].peak  = peak_r[a];
      o_meter[a].clip  = clip_r[a];
    end
    o_evt         = '0;
    o_evt.sat_dac = sat_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dac_valid |=> !o_dac_valid ##1 !o_dac_valid ##1 !o_dac_valid)
  else $error("tba_dac: port valid closer than four cycles");

  // The next word goes out only if all four antennas of its sample arrive,
  // so the check waits for antennas 2 and 3 before it asks for the slot
  a_slot_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dac_valid && $past(i_beat.valid, 3) && $past(i_beat.valid, 2) && $past(i_beat.valid, 1) &&
       i_beat.valid) ##1 i_beat.valid ##1 i_beat.valid |-> ##2 o_dac_valid)
  else $error("tba_dac: port valid missed its slot while samples arrive");

  a_antenna_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_beat.valid && $past(
      i_beat.valid
  )) |-> ant == $past(
      ant
  ) + 2'd1)
  else $error("tba_dac: antenna slots out of order");

  a_gate_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_valid_r |-> (o_dac_iq[0] == '0 || $past(
      stage_gate_r[0]
  )) && (o_dac_iq[1] == '0 || $past(
      stage_gate_r[1]
  )) && (o_dac_iq[2] == '0 || $past(
      stage_gate_r[2]
  )) && (o_dac_iq[3] == '0 || $past(
      stage_gate_r[3]
  )))
  else $error("tba_dac: non-zero sample with every gate closed");

  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag4_r.valid |-> !acc_sum[POWER_W])
  else $error("tba_dac: power accumulator wrapped");

  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tag4_r.valid && seen_r[mant]) |-> (tag4_r.sof || count_r[mant] <= last_count))
  else $error("tba_dac: window count beyond its length");
`endif

endmodule
