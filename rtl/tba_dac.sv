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

  logic [1:0] ant;

  assign ant = i_beat.ant;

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

  // Gate with the reset so the port is quiet in the first reset cycle too
  assign o_dac_valid = port_valid_r && i_rst_n;
  assign o_dac_iq = port_iq_r;

  // METERS
  // The meters take each sample as it enters the unit, zero while no gate is open
  cplx16_t meter_sample;
  logic    clip;

  assign meter_sample = i_beat.gate ? i_beat.iq : '0;

  tba_meter #(
      .N_CH(N_ANT)
  ) u_meter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_beat.valid),
      .i_ch        (ant),
      .i_sof       (i_beat.sof),
      .i_sample    (meter_sample),
      .i_log2      (i_cfg.meter_log2),
      .i_clip_level(i_cfg.clip_level),
      .i_clr_peak  (i_meter_clr_peak),
      .i_clr_clip  (i_meter_clr_clip),
      .o_meter     (o_meter),
      .o_clip      (clip)
  );

  always_comb begin
    o_evt         = '0;
    o_evt.sat_dac = clip;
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
`endif

endmodule
