// Per-antenna delay of 0 to 63 samples on one single-port SRAM holding sample pairs.
module tba_mix_delay
  import tba_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_lock,
    input  logic      [N_ANT-1:0][5:0] i_delay,  // frame bank
    input  ant_beat_t                  i_beat,
    output ant_beat_t                  o_beat
);

  localparam int unsigned POS_W = 6;
  localparam int unsigned N_POS = 1 << POS_W;
  localparam int unsigned WORD_W = POS_W - 1;
  localparam int unsigned ADDR_W = 2 + WORD_W;
  localparam int unsigned SAMPLE_W = $bits(cplx16_t);
  localparam int unsigned N_PATCH = 2;

  typedef enum logic [2:0] {
    SRC_ZERO,
    SRC_INPUT,
    SRC_PREV,
    SRC_PATCH,
    SRC_RAM_LOW,
    SRC_RAM_HIGH
  } source_e;

  // Sample n is written at position n + delay and read back at position n,
  // so the read side runs at a fixed cadence. Pairs are read at even steps and
  // written at odd steps; a pair completed at an even step waits one step.
  // Every read clears the position's valid bit, so positions skipped by a
  // growing delay read as zeros. A new frame starting at an odd position after
  // a change, and an unpaired old sample left at a growing delay, go to patch
  // registers because the macro has no write mask.

  // STEP AND CURRENT DELAY
  logic [      1:0]            ant;
  logic [POS_W-1:0]            pos_r;
  logic [N_ANT-1:0]            seen_r;
  logic [N_ANT-1:0][POS_W-1:0] delay_r;
  logic [POS_W-1:0]            delay_cur;
  logic [POS_W-1:0]            delay_new;
  logic [POS_W-1:0]            delay_eff;
  logic                        changed;
  logic                        grow;
  logic [POS_W-1:0]            wpos;
  logic                        odd_step;

  assign ant = i_beat.ant;
  assign odd_step = pos_r[0];
  assign delay_cur = seen_r[ant] ? delay_r[ant] : i_delay[ant];
  assign delay_new = i_delay[ant];
  assign changed = i_beat.valid && i_beat.sof && (delay_new != delay_cur);
  assign grow = delay_new > delay_cur;
  assign delay_eff = i_beat.sof ? delay_new : delay_cur;
  assign wpos = pos_r + delay_eff;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r   <= '0;
      seen_r  <= '0;
      delay_r <= '0;
    end else begin
      if (i_lock) begin
        pos_r <= '0;
      end else if (i_beat.valid && ant == 2'd3) begin
        pos_r <= pos_r + 1'b1;
      end
      if (i_beat.valid && i_beat.sof) begin
        seen_r[ant]  <= 1'b1;
        delay_r[ant] <= delay_new;
      end
    end
  end

  // WRITE SIDE
  logic [     N_ANT-1:0]                               held_valid_r;
  logic [     N_ANT-1:0][     POS_W-1:0]               held_pos_r;
  logic [     N_ANT-1:0][  SAMPLE_W-1:0]               held_iq_r;
  logic [     N_ANT-1:0]                               pend_valid_r;
  logic [     N_ANT-1:0][    WORD_W-1:0]               pend_word_r;
  logic [     N_ANT-1:0][2*SAMPLE_W-1:0]               pend_data_r;
  logic [     N_ANT-1:0][   N_PATCH-1:0]               patch_valid_r;
  logic [     N_ANT-1:0][   N_PATCH-1:0][   POS_W-1:0] patch_pos_r;
  logic [     N_ANT-1:0][   N_PATCH-1:0][SAMPLE_W-1:0] patch_iq_r;
  logic [     N_ANT-1:0]                               prev_valid_r;
  logic [     N_ANT-1:0][     POS_W-1:0]               prev_pos_r;
  logic [     N_ANT-1:0][  SAMPLE_W+1:0]               prev_data_r;  // {gate, sof, iq}
  logic [     N_ANT-1:0][     N_POS-1:0]               filled_r;
  logic                                                pair_done;
  logic [2*SAMPLE_W-1:0]                               pair_data;
  logic                                                ram_en;
  logic                                                ram_we;
  logic [    ADDR_W-1:0]                               ram_addr;
  logic [2*SAMPLE_W-1:0]                               ram_wdata;
  logic [2*SAMPLE_W-1:0]                               ram_rdata;

  // Delays of zero and one are served by the bypass, so only longer ones patch
  logic                                                patch_old;
  logic                                                patch_new;

  assign patch_old = changed && held_valid_r[ant] && grow && (delay_cur > POS_W'(1));
  assign patch_new = changed && wpos[0] && (delay_new > POS_W'(1));

  assign pair_done = i_beat.valid && !changed && wpos[0];
  assign pair_data = {i_beat.iq, held_iq_r[ant]};

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {ant, pos_r[POS_W-1:1]};
    ram_wdata = pair_data;
    if (i_beat.valid) begin
      if (!odd_step) begin
        ram_en = 1'b1;
      end else if (pair_done) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = {ant, wpos[POS_W-1:1]};
      end else if (pend_valid_r[ant]) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = {ant, pend_word_r[ant]};
        ram_wdata = pend_data_r[ant];
      end
    end
  end

  tba_ram_sp #(
      .DEPTH(N_ANT * N_POS / 2),
      .WIDTH(2 * SAMPLE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r  <= '0;
      pend_valid_r  <= '0;
      patch_valid_r <= '0;
      prev_valid_r  <= '0;
      filled_r      <= '0;
    end else if (i_lock) begin
      held_valid_r  <= '0;
      pend_valid_r  <= '0;
      patch_valid_r <= '0;
      prev_valid_r  <= '0;
      filled_r      <= '0;
    end else if (i_beat.valid) begin
      prev_valid_r[ant] <= 1'b1;
      filled_r[ant][wpos] <= 1'b1;
      filled_r[ant][pos_r] <= 1'b0;
      if (changed) begin
        if (patch_old) begin
          patch_valid_r[ant][0] <= 1'b1;
        end
        if (wpos[0]) begin
          if (patch_new) begin
            patch_valid_r[ant][1] <= 1'b1;
          end
          held_valid_r[ant] <= 1'b0;
        end else begin
          held_valid_r[ant] <= 1'b1;
        end
      end else begin
        held_valid_r[ant] <= !wpos[0];
      end
      if (odd_step && !pair_done) begin
        pend_valid_r[ant] <= 1'b0;
      end
      if (pair_done && !odd_step) begin
        pend_valid_r[ant] <= 1'b1;
      end
      for (int p = 0; p < N_PATCH; p++) begin
        if (patch_valid_r[ant][p] && patch_pos_r[ant][p] == pos_r) begin
          patch_valid_r[ant][p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat.valid) begin
      prev_pos_r[ant]  <= wpos;
      prev_data_r[ant] <= {i_beat.gate, i_beat.sof, i_beat.iq};
      if (!wpos[0] || changed) begin
        held_pos_r[ant] <= wpos;
        held_iq_r[ant]  <= i_beat.iq;
      end
      if (patch_old) begin
        patch_pos_r[ant][0] <= held_pos_r[ant];
        patch_iq_r[ant][0]  <= held_iq_r[ant];
      end
      if (patch_new) begin
        patch_pos_r[ant][1] <= wpos;
        patch_iq_r[ant][1]  <= i_beat.iq;
      end
      if (pair_done && !odd_step) begin
        pend_word_r[ant] <= wpos[POS_W-1:1];
        pend_data_r[ant] <= pair_data;
      end
    end
  end

  // GATE AND MARKER PER POSITION
  logic [1:0] flags_rdata;

  tba_ram_2p #(
      .DEPTH(N_ANT * N_POS),
      .WIDTH(2)
  ) u_flags (
      .i_clk  (i_clk),
      .i_we   (i_beat.valid),
      .i_waddr({ant, wpos}),
      .i_wdata({i_beat.gate, i_beat.sof}),
      .i_re   (i_beat.valid),
      .i_raddr({ant, pos_r}),
      .o_rdata(flags_rdata)
  );

  // READ SIDE
  source_e source;
  logic [SAMPLE_W-1:0] patch_iq;
  source_e source1_r;
  logic valid1_r;
  logic [1:0] ant1_r;
  logic [SAMPLE_W+1:0] direct1_r;  // {gate, sof, iq} of the input or previous sample
  logic [SAMPLE_W-1:0] patch1_r;
  logic [N_ANT-1:0][SAMPLE_W-1:0] ram_high_r;
  logic read1_r;

  always_comb begin
    patch_iq = patch_iq_r[ant][0];
    if (patch_valid_r[ant][1] && patch_pos_r[ant][1] == pos_r) begin
      patch_iq = patch_iq_r[ant][1];
    end
    if (wpos == pos_r) begin
      source = SRC_INPUT;
    end else if (prev_valid_r[ant] && prev_pos_r[ant] == pos_r) begin
      source = SRC_PREV;
    end else if (!filled_r[ant][pos_r]) begin
      source = SRC_ZERO;
    end else if ((patch_valid_r[ant][0] && patch_pos_r[ant][0] == pos_r)
                 || (patch_valid_r[ant][1] && patch_pos_r[ant][1] == pos_r)) begin
      source = SRC_PATCH;
    end else if (!pos_r[0]) begin
      source = SRC_RAM_LOW;
    end else begin
      source = SRC_RAM_HIGH;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      read1_r  <= 1'b0;
    end else begin
      valid1_r <= i_beat.valid && !i_lock;
      read1_r  <= ram_en && !ram_we;
    end
  end

  always_ff @(posedge i_clk) begin
    source1_r <= source;
    ant1_r    <= ant;
    direct1_r <= (source == SRC_INPUT) ? {i_beat.gate, i_beat.sof, i_beat.iq} : prev_data_r[ant];
    patch1_r  <= patch_iq;
    if (read1_r) begin
      ram_high_r[ant1_r] <= ram_rdata[2*SAMPLE_W-1:SAMPLE_W];
    end
  end

  // OUTPUT
  ant_beat_t beat_nxt;
  ant_beat_t beat_r;

  always_comb begin
    beat_nxt       = '0;
    beat_nxt.valid = valid1_r;
    beat_nxt.ant   = ant1_r;
    unique case (source1_r)
      SRC_INPUT, SRC_PREV: begin
        beat_nxt.gate = direct1_r[SAMPLE_W+1];
        beat_nxt.sof  = direct1_r[SAMPLE_W];
        beat_nxt.iq   = direct1_r[SAMPLE_W-1:0];
      end
      SRC_PATCH: begin
        {beat_nxt.gate, beat_nxt.sof} = flags_rdata;
        beat_nxt.iq = patch1_r;
      end
      SRC_RAM_LOW: begin
        {beat_nxt.gate, beat_nxt.sof} = flags_rdata;
        beat_nxt.iq = ram_rdata[SAMPLE_W-1:0];
      end
      SRC_RAM_HIGH: begin
        {beat_nxt.gate, beat_nxt.sof} = flags_rdata;
        beat_nxt.iq = ram_high_r[ant1_r];
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r <= beat_nxt;
    end
  end

  assign o_beat = beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A pair waiting from the even step is written before the next one completes
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat.valid && odd_step && pair_done) |-> !pend_valid_r[ant])
  else $error("tba_mix_delay: two pair writes in one slot on antenna %0d", ant);

  a_patch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      changed |-> !(patch_new && patch_valid_r[ant][1]) && !(patch_old && patch_valid_r[ant][0]))
  else $error("tba_mix_delay: delay change on antenna %0d before the last one drained", ant);

  a_antenna_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_lock) (i_beat.valid && $past(
      i_beat.valid
  ) && !$past(
      i_lock
  )) |-> ant == $past(
      ant
  ) + 2'd1)
  else $error("tba_mix_delay: antenna slots out of order");
`endif

endmodule
