// ADC ports of the four antennas: samples taken in the timer's slots, cadence check and meters.
module tba_adc
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_adc_valid,
    input  logic      [N_ANT-1:0][31:0] i_adc_iq,
    input  adc_tick_t                   i_tick,
    // only the meter fields of the frame bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output adc_beat_t                   o_beat,
    output meter_t    [N_ANT-1:0]       o_meter,
    input  logic      [N_ANT-1:0]       i_meter_clr_peak,
    input  logic      [N_ANT-1:0]       i_meter_clr_clip,
    output rx_evt_t                     o_evt
);

  // PORT REGISTERS
  // The timer's tick of cycle t arrives in cycle t + 1, together with these.
  logic                   port_valid_r;
  logic [N_ANT-1:0][31:0] port_iq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
    end else begin
      port_valid_r <= i_adc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adc_valid) begin
      port_iq_r <= i_adc_iq;
    end
  end

  // SLOTS AND CADENCE
  logic                       beat_valid_r;
  logic                       beat_sof_r;
  logic                       beat_aligned_r;
  logic [ADC_IDX_W-1:0]       beat_idx_r;
  logic [    N_ANT-1:0][31:0] beat_iq_r;
  logic                       cadence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      cadence_r    <= 1'b0;
    end else begin
      beat_valid_r <= i_tick.slot;
      cadence_r    <= i_tick.aligned && (i_tick.slot ? !port_valid_r : port_valid_r);
    end
  end

  // A slot without a sample carries zero on every antenna
  always_ff @(posedge i_clk) begin
    if (i_tick.slot) begin
      beat_sof_r     <= i_tick.sof;
      beat_aligned_r <= i_tick.aligned;
      beat_idx_r     <= i_tick.idx;
      beat_iq_r      <= port_valid_r ? port_iq_r : '0;
    end
  end

  assign o_beat = '{
          valid: beat_valid_r,
          sof: beat_sof_r,
          aligned: beat_aligned_r,
          idx: beat_idx_r,
          iq: beat_iq_r
      };

  // METERS
  // The antennas arrive in the same cycle, so each has its own meter. The
  // clip counters hold the count, and no event follows a clipped sample.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_ANT-1:0] clip;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar a = 0; a < N_ANT; a++) begin : g_meter
    tba_meter #(
        .N_CH(1)
    ) u_meter (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (beat_valid_r),
        .i_ch        (1'b0),
        .i_sof       (beat_sof_r),
        .i_sample    (beat_iq_r[a]),
        .i_log2      (i_cfg.meter_log2),
        .i_clip_level(i_cfg.clip_level),
        .i_clr_peak  (i_meter_clr_peak[a]),
        .i_clr_clip  (i_meter_clr_clip[a]),
        .o_meter     (o_meter[a:a]),
        .o_clip      (clip[a])
    );
  end

  always_comb begin
    o_evt         = '0;
    o_evt.cadence = cadence_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A slot whose port cycle had no valid carries zeros and the cadence event
  a_missing_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat.valid && !$past(port_valid_r) |-> (o_beat.iq == '0) && (o_evt.cadence == o_beat.aligned));
  a_beat_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat.valid && o_beat.aligned |=> !o_beat.valid || !o_beat.aligned);
  a_beat_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat.valid && o_beat.sof |-> o_beat.aligned && (o_beat.idx == '0));
`endif

endmodule
