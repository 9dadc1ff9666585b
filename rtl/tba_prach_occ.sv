// PRACH occasion records, one per carrier and occasion, issued at the tick of the occasion's first sample.
module tba_prach_occ
  import tba_pkg::*;
  import tba_rx_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  adc_tick_t  i_tick,
    // The frame bank is shared by all units and only the PRACH, carrier and TDD fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [9:0] i_sfn,
    input  logic       i_flush,
    output logic       o_occ_valid,
    output prach_rec_t o_occ,
    output logic       o_busy
);

  // CONSTANTS
  localparam int unsigned ADC_PER_SF = SUBFRAME_TS * 4;  // 122,880 ADC samples
  localparam int unsigned POS_W = 17;
  localparam int unsigned SHORT_LEAD_TS = 4832;  // format 4 starts this long before the subframe end
  localparam int unsigned SHORT_CP_TS = 448;

  localparam logic [POS_W-1:0] POS_LAST = POS_W'(ADC_PER_SF - 1);
  localparam logic [POS_W-1:0] POS_SHORT = POS_W'(4 * (SUBFRAME_TS - SHORT_LEAD_TS));  // 103,552
  localparam logic [TS_IDX_W-1:0] SF_TS = TS_IDX_W'(SUBFRAME_TS);
  localparam logic [3:0] LAST_SF = 4'(N_SUBFRAME - 1);

  // First sequence sample from the occasion's subframe start (Ts)
  function automatic logic [TS_IDX_W-1:0] seq_offset(input logic [2:0] format);
    unique case (format)
      3'd0:    return TS_IDX_W'(3168);
      3'd1:    return TS_IDX_W'(21024);
      3'd2:    return TS_IDX_W'(6240);
      3'd3:    return TS_IDX_W'(21024);
      default: return TS_IDX_W'(SUBFRAME_TS - SHORT_LEAD_TS + SHORT_CP_TS);  // 26,336
    endcase
  endfunction

  // SUBFRAME POSITION
  // Counted in ADC slots from each frame start. pos_r, sf_r and base_r
  // describe the latest slot tick, so they are valid in the cycle after it.
  logic                run_r;
  logic [         3:0] sf_r;
  logic [   POS_W-1:0] pos_r;
  logic [TS_IDX_W-1:0] base_r;  // Ts index of the subframe start
  logic                tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      sf_r   <= '0;
      pos_r  <= '0;
      base_r <= '0;
      tick_r <= 1'b0;
    end else begin
      tick_r <= i_tick.slot && i_tick.aligned && !i_flush;
      if (i_tick.slot) begin
        if (!i_tick.aligned || i_flush) begin
          run_r <= 1'b0;
        end else if (i_tick.sof) begin
          run_r  <= 1'b1;
          sf_r   <= '0;
          pos_r  <= '0;
          base_r <= '0;
        end else if (run_r) begin
          if (pos_r != POS_LAST) begin
            pos_r <= pos_r + 1'b1;
          end else if (sf_r != LAST_SF) begin
            pos_r  <= '0;
            sf_r   <= sf_r + 4'd1;
            base_r <= base_r + SF_TS;
          end else begin
            // A frame with no start marker after it ends the count
            run_r <= 1'b0;
          end
        end
      end
    end
  end

  // OCCASION TEST
  // The bank and the SFN are read in the cycle after the slot tick. The bank
  // commits a few slots before a frame start and no occasion starts there.
  logic                          at_sf_start;
  logic                          at_short;
  logic       [N_CAR-1:0]        hit;
  prach_rec_t [N_CAR-1:0]        rec;
  logic       [         15:0][1:0] kinds;
  logic       [1:0]              kind;

  assign at_sf_start = (pos_r == '0);
  assign at_short    = (pos_r == POS_SHORT);

  // The pattern is padded to 16 subframes, so no read passes its end
  always_comb begin
    kinds = '0;
    kinds[N_SUBFRAME-1:0] = i_cfg.tdd_pattern;
    kind = kinds[sf_r];
  end

  always_comb begin
    for (int c = 0; c < N_CAR; c++) begin
      prach_cfg_t          p;
      logic                on;
      logic                long_ok;
      logic                short_ok;
      logic [15:0]         mask;
      p = i_cfg.prach[c];
      mask = 16'(p.sf_mask);
      on = p.en && i_cfg.car_en[c] && (i_cfg.n_rb[c] >= RB_W'(6)) &&
          (i_cfg.n_rb[c] <= RB_W'(MAX_RB)) && mask[sf_r] && !(p.even_only && i_sfn[0]);
      // Formats 0 to 3 need an uplink subframe (type 3 counts as U), format 4
      // an S subframe with two UpPTS symbols (3 counts as 2)
      long_ok = at_sf_start && (p.format <= 3'd3) && kind[1];
      short_ok = at_short && (p.format == 3'd4) && (kind == SF_SPECIAL) && i_cfg.uppts_sym[1];
      hit[c] = tick_r && run_r && !i_flush && on && (long_ok || short_ok);
      rec[c] = '{
          car: 1'(c),
          sfn: i_sfn,
          subframe: sf_r,
          cfg: p,
          seq_start: base_r + seq_offset(p.format)
      };
    end
  end

  // OUTPUT
  // Carrier 0 leaves two cycles after the tick and carrier 1 three cycles after it.
  logic       out_valid_r;
  prach_rec_t out_r;
  logic       late_valid_r;
  prach_rec_t late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      late_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= !i_flush && (hit[0] || late_valid_r);
      late_valid_r <= !i_flush && hit[1];
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= hit[0] ? rec[0] : late_r;
    if (hit[1]) begin
      late_r <= rec[1];
    end
  end

  assign o_occ_valid = i_rst_n && out_valid_r;
  assign o_occ       = out_r;
  assign o_busy      = out_valid_r || late_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sf_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> (sf_r <= LAST_SF))
  else $error("tba_prach_occ: subframe %0d", sf_r);

  a_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tick_r && run_r) |-> (32'($past(i_tick.idx)) == 32'(sf_r) * ADC_PER_SF + 32'(pos_r)))
  else $error("tba_prach_occ: subframe %0d position %0d at ADC index %0d", sf_r, pos_r,
              $past(i_tick.idx));

  a_late_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hit[0] && late_valid_r))
  else $error("tba_prach_occ: an occasion test in the cycle after another");

  a_ticks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick.slot && i_tick.aligned |=> !i_tick.slot)
  else $error("tba_prach_occ: slot ticks in consecutive cycles");

  a_record_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_occ_valid |-> (o_occ.cfg.format <= 3'd4) && (32'(o_occ.seq_start) < FRAME_TS))
  else $error("tba_prach_occ: record of format %0d at Ts %0d", o_occ.cfg.format, o_occ.seq_start);

  c_two_carriers : cover property (@(posedge i_clk) disable iff (!i_rst_n) hit[0] && hit[1]);
  c_short : cover property (@(posedge i_clk) disable iff (!i_rst_n) |hit && at_short);
`endif

endmodule
