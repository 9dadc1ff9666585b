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
    input  tbl_wr_t   i_tbl_wr,
    input  ant_beat_t i_beat,
    output ant_beat_t o_beat,
    output evt_t      o_evt
);

  localparam int unsigned N_STAGE = 2;
  localparam int unsigned PEND_W = 4;
  localparam int unsigned PULSE_BANKS = 2;

  // INPUT REGISTERS
  // Reset, lock and the table load record are registered on entry, so that
  // few flops see the hold paths from these ports, which are timed against
  // the whole clock tree. The unit therefore leaves reset, and a load hands
  // its bank over, one cycle later than the ports show. The registered lock
  // clears the first stage past its input and the whole second stage. No
  // sample can reach that state in the cycle after a lock, because the unit
  // is drained by then.
  logic          rst_n_r;
  logic          lock_r;
  tbl_wr_t       tbl_wr_r;
  logic    [6:0] pulse_len_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r         <= 1'b0;
      tbl_wr_r.valid <= 1'b0;
    end else begin
      lock_r         <= i_lock;
      tbl_wr_r.valid <= i_tbl_wr.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tbl_wr_r.id   <= i_tbl_wr.id;
    tbl_wr_r.tap  <= i_tbl_wr.tap;
    tbl_wr_r.last <= i_tbl_wr.last;
    tbl_wr_r.data <= i_tbl_wr.data;
    pulse_len_r   <= i_cfg.cfr_pulse_len;
  end

  // PULSE BANKS
  // A table load fills the bank that is not the latest and hands it over
  // with its last tap. The stages pick their bank at their own markers.
  logic [PULSE_BANKS-1:0][PULSE_TAPS-1:0][31:0] pulse_r;
  logic [PULSE_BANKS-1:0][     TAP_W-1:0]       last_tap_r;  // pulse length - 1
  logic [PULSE_BANKS-1:0]                       loaded_r;
  logic                                         latest_r;
  logic                                         fill;
  logic                                         pulse_wr;
  logic [      TAP_W-1:0]                       last_tap_in;

  assign fill = !latest_r;
  assign pulse_wr = tbl_wr_r.valid && tbl_wr_r.id == TBL_PULSE;

  // A length of 0 acts as 1 and one above the table as the whole table
  assign last_tap_in = (pulse_len_r == '0) ? '0
                     : (pulse_len_r > 7'(PULSE_TAPS)) ? TAP_W'(PULSE_TAPS - 1)
                     : TAP_W'(pulse_len_r - 7'd1);

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      last_tap_r <= '0;
      loaded_r   <= '0;
      latest_r   <= 1'b0;
    end else if (pulse_wr && tbl_wr_r.last) begin
      last_tap_r[fill] <= last_tap_in;
      loaded_r[fill]   <= 1'b1;
      latest_r         <= fill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pulse_wr) pulse_r[fill][tbl_wr_r.tap] <= tbl_wr_r.data;
  end

  // STAGES
  ant_beat_t               beat [N_STAGE+1];
  logic      [N_STAGE-1:0] skip;
  logic      [N_STAGE-1:0] sat;

  assign beat[0] = i_beat;

  for (genvar s = 0; s < N_STAGE; s++) begin : g_stage
    tba_cfr_stage #(
        .BANKS(PULSE_BANKS)
    ) u_stage (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n_r),
        .i_lock        ((s == 0) ? i_lock : lock_r),
        .i_lock_late   (lock_r),
        .i_thresh      (i_cfg.cfr_thresh[s]),
        .i_bypass      (i_cfg.cfr_bypass[s]),
        .i_pulse       (pulse_r),
        .i_pulse_last  (last_tap_r),
        .i_pulse_loaded(loaded_r),
        .i_latest      (latest_r),
        .i_beat        (beat[s]),
        .o_beat        (beat[s+1]),
        .o_skip        (skip[s]),
        .o_sat         (sat[s])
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
    if (!rst_n_r) begin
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

  // Loads are whole tables, so every pulse load ends on tap 63
  a_pulse_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pulse_wr |-> (tbl_wr_r.last == (tbl_wr_r.tap == TAP_W'(PULSE_TAPS - 1))))
  else $error("tba_cfr: pulse load ends at tap %0d", tbl_wr_r.tap);

  for (genvar s = 0; s < N_STAGE; s++) begin : g_fill_check
    a_fill_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pulse_wr |-> !g_stage[s].u_stage.bank_busy[fill])
    else $error("tba_cfr: pulse load writes bank %0d while stage %0d uses it", fill, s);
  end

  // A pulse stalls when its stream stops and the lock clears it, so a
  // generator can still be set at a lock. What the relock drain must leave
  // is a unit with no sample in it, which holds once no sample has entered
  // for CFR_LAT cycles.
  localparam int unsigned IDLE_W = $clog2(CFR_LAT + 1);
  logic [IDLE_W-1:0] idle_r;  // cycles since the last input sample

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= IDLE_W'(CFR_LAT);
    end else if (i_beat.valid) begin
      idle_r <= '0;
    end else if (idle_r != IDLE_W'(CFR_LAT)) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  a_lock_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lock |-> (idle_r == IDLE_W'(CFR_LAT)))
  else $error("tba_cfr: lock with samples in flight, the last one %0d cycles ago", idle_r);
`endif

endmodule
