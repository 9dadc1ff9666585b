// Window table banks and coefficient read of tba_cpw.
module tba_cpw_bank
  import tba_pkg::*;
  import tba_cpw_pkg::*;
#(
    parameter int unsigned GAIN_DELAY = 4  // stage 5 to the window inputs
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Only the window taps and their low 16 bits are used here
    // verilator lint_off UNUSEDSIGNAL
    input  tbl_wr_t                  i_tbl_wr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     i_valid,     // stage 2 slot
    input  logic    [  STREAM_W-1:0] i_stream,
    input  logic                     i_synced,    // a frame start was seen since the lock
    input  logic                     i_sof,       // sample 0 of a frame
    input  logic                     i_first,     // sample 0 of a symbol
    input  logic    [  N_STREAM-1:0] i_whole,     // playing symbol was played from sample 0
    input  logic    [     TAP_W-1:0] i_rise_tap,  // stage 3
    input  logic    [     TAP_W-1:0] i_fall_tap,
    input  logic    [     TAP_W-1:0] i_ramp_tap,
    input  logic                     i_window,    // stage 5
    input  logic                     i_overlap,
    input  logic                     i_ramp,
    output logic    [CPW_GAIN_W-1:0] o_gain_cur,  // u1.15, 1.0 outside the window
    output logic    [CPW_GAIN_W-1:0] o_gain_sfx,  // u1.15, zero without overlap
    output logic    [CPW_GAIN_W-1:0] o_gain_ramp  // u1.15, 1.0 outside the ramp
);

  localparam logic [CPW_GAIN_W-1:0] GAIN_ONE = CPW_GAIN_W'(1) << (CPW_COEF_W - 1);
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned READS = 3;  // rise, fall, ramp

  // TABLE LOAD
  // The port is registered first so that its short paths from the
  // neighbouring block end on a few flops only.
  logic                  load_valid_r;
  logic [     N_CAR-1:0] load_car_r;
  logic [     TAP_W-1:0] load_tap_r;
  logic                  load_last_r;
  logic [CPW_COEF_W-1:0] load_data_r;
  logic                  win_tap;

  assign win_tap = i_tbl_wr.valid && ((i_tbl_wr.id == TBL_WIN0) || (i_tbl_wr.id == TBL_WIN1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
    end else begin
      load_valid_r <= win_tap;
    end
  end

  always_ff @(posedge i_clk) begin
    load_car_r  <= (i_tbl_wr.id == TBL_WIN1) ? N_CAR'(2'b10) : N_CAR'(2'b01);
    load_tap_r  <= i_tbl_wr.tap;
    load_last_r <= i_tbl_wr.last;
    load_data_r <= i_tbl_wr.data[CPW_COEF_W-1:0];
  end

  // BANKS
  // Each carrier writes the bank that is not its latest complete one, and the
  // last tap makes that bank the latest.
  logic [N_CAR-1:0]                                              latest_r;
  logic [N_CAR-1:0][CPW_BANKS-1:0][WIN_TAPS-1:0][CPW_COEF_W-1:0] bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_r <= '0;
    end else begin
      for (int c = 0; c < N_CAR; c++) begin
        if (load_valid_r && load_car_r[c] && load_last_r) begin
          latest_r[c] <= !latest_r[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CAR; c++) begin
      for (int b = 0; b < CPW_BANKS; b++) begin
        for (int t = 0; t < WIN_TAPS; t++) begin
          if (load_valid_r && load_car_r[c] && (latest_r[c] != 1'(b))
              && (load_tap_r == TAP_W'(t))) begin
            bank_r[c][b][t] <= load_data_r;
          end
        end
      end
    end
  end

  // BANK IN FORCE PER STREAM
  // A stream takes its carrier's latest bank at its own sample 0 of every
  // frame, and follows it until the first frame start after a lock. A symbol
  // keeps the bank it started with for all three reads, including the
  // falling window on its predecessor's suffix. A symbol that missed its
  // first samples has no overlap and uses the bank in force.
  logic [N_STREAM-1:0] force_r;
  logic [N_STREAM-1:0] symbol_r;
  logic                carrier2;
  logic                force2;
  logic                symbol2;

  assign carrier2 = i_stream[0];
  assign force2   = (!i_synced || i_sof) ? latest_r[carrier2] : force_r[i_stream];
  assign symbol2  = (i_first || !i_whole[i_stream]) ? force2 : symbol_r[i_stream];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r  <= '0;
      symbol_r <= '0;
    end else if (i_valid) begin
      force_r[i_stream] <= force2;
      if (i_first) begin
        symbol_r[i_stream] <= force2;
      end
    end
  end

  logic [CPW_TABLE_W-1:0] symbol_table_r;

  always_ff @(posedge i_clk) begin
    symbol_table_r <= {carrier2, symbol2};
  end

  // COEFFICIENT READ
  // Stage 3 picks the symbol's table and the low tap bits in each group of
  // eight taps, stage 4 picks the group.
  logic [WIN_TAPS-1:0][CPW_COEF_W-1:0]                 table3;
  logic [   READS-1:0][    GROUPS-1:0][CPW_COEF_W-1:0] group_r;
  logic [   READS-1:0][   GROUP_W-1:0]                 high_r;
  logic [   READS-1:0][CPW_COEF_W-1:0]                 coef_r;
  logic [   READS-1:0][     TAP_W-1:0]                 tap3;

  assign table3 = bank_r[symbol_table_r[1]][symbol_table_r[0]];
  assign tap3   = {i_ramp_tap, i_fall_tap, i_rise_tap};

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < READS; k++) begin
      for (int h = 0; h < GROUPS; h++) begin
        group_r[k][h] <= table3[GROUPS*h+32'(tap3[k][GROUP_W-1:0])];
      end
      high_r[k] <= tap3[k][TAP_W-1:GROUP_W];
    end
    for (int k = 0; k < READS; k++) begin
      coef_r[k] <= group_r[k][high_r[k]];
    end
  end

  // GAINS
  logic [CPW_GAIN_W-1:0] gain_cur5;
  logic [CPW_GAIN_W-1:0] gain_sfx5;
  logic [CPW_GAIN_W-1:0] gain_ramp5;

  assign gain_cur5  = i_window ? {1'b0, coef_r[0]} : GAIN_ONE;
  assign gain_sfx5  = i_overlap ? {1'b0, coef_r[1]} : '0;
  assign gain_ramp5 = i_ramp ? {1'b0, coef_r[2]} : GAIN_ONE;

  logic [GAIN_DELAY-1:0][READS-1:0][CPW_GAIN_W-1:0] gain_r;

  always_ff @(posedge i_clk) begin
    gain_r[0] <= {gain_ramp5, gain_sfx5, gain_cur5};
    for (int k = 1; k < GAIN_DELAY; k++) begin
      gain_r[k] <= gain_r[k-1];
    end
  end

  assign o_gain_cur  = gain_r[GAIN_DELAY-1][0];
  assign o_gain_sfx  = gain_r[GAIN_DELAY-1][1];
  assign o_gain_ramp = gain_r[GAIN_DELAY-1][2];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (win_tap && (i_tbl_wr.tap != '0)) |-> ($past(
      win_tap
  ) && ($past(
      i_tbl_wr.id
  ) == i_tbl_wr.id) && ($past(
      i_tbl_wr.tap
  ) + 1'b1 == i_tbl_wr.tap)))
  else $error("tba_cpw: window tap %0d out of order", i_tbl_wr.tap);

  a_load_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    win_tap |-> (i_tbl_wr.last == (i_tbl_wr.tap == '1)))
  else $error("tba_cpw: last flag on window tap %0d", i_tbl_wr.tap);

  // After the first frame start every stream of a carrier uses one bank, and
  // a load may only write the other. A symbol played from its sample 0 keeps
  // its bank past the frame start, so that bank must be the latest too.
  for (genvar s = 0; s < N_STREAM; s++) begin : g_bank_free
    a_bank_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_valid_r && load_car_r[s%N_CAR] && i_synced)
        |-> (force_r[s] == latest_r[s%N_CAR]))
    else $error("tba_cpw: load writes the bank in force on stream %0d", s);

    a_symbol_bank_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_valid_r && load_car_r[s%N_CAR] && i_synced && i_whole[s])
        |-> (symbol_r[s] == latest_r[s%N_CAR]))
    else $error("tba_cpw: load writes the bank of the playing symbol on stream %0d", s);
  end
`endif

endmodule
