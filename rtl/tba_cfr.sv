// Two-stage peak cancellation of the four antenna streams.
module tba_cfr
  import tba_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_lock,
    // The frame bank is shared by all units and only the CFR fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ant_beat_t i_beat,
    output ant_beat_t o_beat,
    output evt_t      o_evt
);

  localparam int unsigned N_STAGE = 2;
  localparam int unsigned PEND_W = 4;

  // PULSE TABLE
  // Both stages share one copy, taken when antenna 0 brings a frame marker
  // into the first stage.
  logic                        pulse_seen_r;
  logic [PULSE_TAPS-1:0][31:0] pulse_r;
  logic [           6:0]       pulse_len_r;
  logic [PULSE_TAPS-1:0][31:0] pulse;
  logic [           6:0]       pulse_len;
  logic                        pulse_marker;

  assign pulse_marker = i_beat.valid && i_beat.sof && i_beat.ant == 2'd0;
  assign pulse = pulse_seen_r ? pulse_r : i_cfg.pulse;
  assign pulse_len = pulse_seen_r ? pulse_len_r : i_cfg.cfr_pulse_len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_seen_r <= 1'b0;
    end else if (pulse_marker) begin
      pulse_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pulse_marker) begin
      pulse_r     <= i_cfg.pulse;
      pulse_len_r <= i_cfg.cfr_pulse_len;
    end
  end

  // STAGES
  ant_beat_t               beat [N_STAGE+1];
  logic      [N_STAGE-1:0] skip;
  logic      [N_STAGE-1:0] sat;

  assign beat[0] = i_beat;

  for (genvar s = 0; s < N_STAGE; s++) begin : g_stage
    tba_cfr_stage u_stage (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_lock     (i_lock),
        .i_thresh   (i_cfg.cfr_thresh[s]),
        .i_bypass   (i_cfg.cfr_bypass[s]),
        .i_pulse    (pulse),
        .i_pulse_len(pulse_len),
        .i_beat     (beat[s]),
        .o_beat     (beat[s+1]),
        .o_skip     (skip[s]),
        .o_sat      (sat[s])
    );
  end

  assign o_beat = beat[N_STAGE];

  // EVENTS
  // Both stages can raise an event in one cycle; the second one is held and
  // sent in a later cycle so the counters lose nothing.
  logic [PEND_W-1:0] skip_pend_r;
  logic [PEND_W-1:0] sat_pend_r;
  logic              skip_evt_r;
  logic              sat_evt_r;

  function automatic logic [PEND_W:0] merge(input logic [N_STAGE-1:0] now,
                                            input logic [PEND_W-1:0] pending);
    logic [PEND_W+1:0] total;
    total = (PEND_W + 2)'(pending) + (PEND_W + 2)'(now[0]) + (PEND_W + 2)'(now[1]);
    if (total == '0) return '0;
    total = total - 1'b1;
    if (total > (PEND_W + 2)'({PEND_W{1'b1}})) total = (PEND_W + 2)'({PEND_W{1'b1}});
    return {1'b1, PEND_W'(total)};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_pend_r <= '0;
      sat_pend_r  <= '0;
      skip_evt_r  <= 1'b0;
      sat_evt_r   <= 1'b0;
    end else begin
      {skip_evt_r, skip_pend_r} <= merge(skip, skip_pend_r);
      {sat_evt_r, sat_pend_r}   <= merge(sat, sat_pend_r);
    end
  end

  always_comb begin
    o_evt          = '0;
    o_evt.cfr_skip = skip_evt_r;
    o_evt.sat_cfr  = sat_evt_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each stage skips at most four peaks in eight cycles, so the skip backlog
  // stays short; the saturation backlog can fill only if both stages
  // saturate nearly every sample, and then it holds at its maximum.
  a_skip_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&skip_pend_r))
  else $error("tba_cfr: skip event backlog full");
`endif

endmodule
