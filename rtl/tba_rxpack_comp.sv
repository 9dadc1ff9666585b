// Resource-block compression and byte packing of a job's bins into 16-byte beats.
module tba_rxpack_comp
  import tba_pkg::*;
  import tba_rx_pkg::RB_BYTES_COMP;
  import tba_grid_pkg::N_EXP;
  import tba_grid_pkg::comp_val_t;
  import tba_grid_pkg::comp_sum_t;
  import tba_grid_pkg::fit_mask;
  import tba_grid_pkg::pick_exp;
  import tba_grid_pkg::round_bias;
  import tba_grid_pkg::mant_of;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_valid,
    input cplx16_t i_bin,
    input logic    i_last,  // last bin of the job
    input logic    i_comp,

    output logic                  o_valid,
    output logic [AXI_DATA_W-1:0] o_beat,
    output logic                  o_last,     // last beat of the job
    output logic                  o_sat,      // with o_last: an RB of the job saturated
    output logic                  o_sat_evt,
    output logic                  o_busy
);

  localparam int unsigned REC_WORDS = SC_PER_RB;
  localparam int unsigned REC_VALS = 2 * SC_PER_RB;
  localparam int unsigned COMP_WORDS = RB_BYTES_COMP / 4;
  localparam int unsigned BEAT_WORDS = AXI_DATA_W / 32;
  localparam int unsigned WIN_WORDS = 16;
  localparam int unsigned CNT_W = 4;

  typedef logic [CNT_W-1:0] cnt_t;

  // INPUT REGISTER
  logic    in_valid_r;
  cplx16_t in_bin_r;
  logic    in_last_r;
  logic    in_comp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_bin_r  <= i_bin;
      in_last_r <= i_last;
      in_comp_r <= i_comp;
    end
  end

  // FIT MASK PER BIN
  logic                m_valid_r;
  cplx16_t             m_bin_r;
  logic                m_last_r;
  logic                m_comp_r;
  logic    [N_EXP-1:0] m_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
    end else begin
      m_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      m_bin_r  <= in_bin_r;
      m_last_r <= in_last_r;
      m_comp_r <= in_comp_r;
      m_mask_r <= fit_mask(in_bin_r.i) & fit_mask(in_bin_r.q);
    end
  end

  // RECORD GATHER, one RB or the tail of a job
  cplx16_t [REC_WORDS-1:0] col_r;
  cnt_t                    col_cnt_r;
  logic    [    N_EXP-1:0] col_mask_r;
  logic                    rec_done;

  assign rec_done = m_valid_r && ((col_cnt_r == cnt_t'(REC_WORDS - 1)) || m_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_cnt_r <= '0;
    end else if (m_valid_r) begin
      col_cnt_r <= rec_done ? '0 : col_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_valid_r) begin
      col_r[col_cnt_r] <= m_bin_r;
      col_mask_r <= (col_cnt_r == '0) ? m_mask_r : (col_mask_r & m_mask_r);
    end
  end

  // HOLD
  // A record stays here for the next two stages. Records are at least seven
  // cycles apart (a job's last RB-sized record is followed by at most an
  // 11-bin tail), so no hold register is needed behind it.
  logic                    h_valid_r;
  cplx16_t [REC_WORDS-1:0] h_words_r;
  cnt_t                    h_words_cnt_r;
  logic    [    N_EXP-1:0] h_mask_r;
  logic                    h_last_r;
  logic                    h_comp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_valid_r <= 1'b0;
    end else begin
      h_valid_r <= rec_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_done) begin
      for (int unsigned k = 0; k < REC_WORDS; k++) begin
        if (cnt_t'(k) < col_cnt_r) begin
          h_words_r[k] <= col_r[k];
        end else if (cnt_t'(k) == col_cnt_r) begin
          h_words_r[k] <= m_bin_r;
        end else begin
          h_words_r[k] <= '0;
        end
      end
      h_words_cnt_r <= col_cnt_r + 1'b1;
      h_mask_r      <= ((col_cnt_r == '0) ? '1 : col_mask_r) & m_mask_r;
      h_last_r      <= m_last_r;
      h_comp_r      <= m_comp_r;
    end
  end

  // EXPONENT
  logic             e_valid_r;
  logic [EXP_W-1:0] e_exp_r;
  logic             e_sat_r;
  logic             e_comp_r;
  logic             e_last_r;
  cnt_t             e_words_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= h_valid_r;
    end
  end

  // An RB that no exponent holds takes exponent 7 with saturated mantissas
  always_ff @(posedge i_clk) begin
    if (h_valid_r) begin
      e_exp_r       <= pick_exp(h_mask_r);
      e_sat_r       <= h_comp_r && !h_mask_r[N_EXP-1];
      e_comp_r      <= h_comp_r;
      e_last_r      <= h_last_r;
      e_words_cnt_r <= h_comp_r ? cnt_t'(COMP_WORDS) : h_words_cnt_r;
    end
  end

  // ROUNDING ADD
  logic                           s_valid_r;
  comp_sum_t [REC_VALS-1:0]       s_sum_r;
  logic      [   EXP_W-1:0]       s_exp_r;
  logic                           s_sat_r;
  logic                           s_comp_r;
  logic                           s_last_r;
  cnt_t                           s_words_cnt_r;
  logic      [REC_VALS-1:0][15:0] h_vals;
  comp_sum_t                      bias;

  assign h_vals = h_words_r;
  assign bias   = e_comp_r ? round_bias(e_exp_r) : comp_sum_t'(0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else begin
      s_valid_r <= e_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e_valid_r) begin
      for (int unsigned j = 0; j < REC_VALS; j++) begin
        s_sum_r[j] <= comp_sum_t'(comp_val_t'(h_vals[j])) + bias;
      end
      s_exp_r       <= e_exp_r;
      s_sat_r       <= e_sat_r;
      s_comp_r      <= e_comp_r;
      s_last_r      <= e_last_r;
      s_words_cnt_r <= e_words_cnt_r;
    end
  end

  // SHIFT AND SATURATE
  // A compressed record is the exponent byte and 24 nine-bit mantissas, LSB
  // first. An uncompressed one is the words as read.
  logic                          r_valid_r;
  logic [   REC_WORDS-1:0][31:0] r_rec_r;
  cnt_t                          r_words_cnt_r;
  logic                          r_sat_r;
  logic                          r_last_r;
  logic [REC_WORDS*32-1:0]       rec_comp;
  logic [REC_WORDS*32-1:0]       rec_raw;

  always_comb begin
    rec_comp      = '0;
    rec_comp[7:0] = 8'(s_exp_r);
    for (int unsigned j = 0; j < REC_VALS; j++) begin
      rec_comp[8+MANT_W*j+:MANT_W] = mant_of(s_sum_r[j], s_exp_r);
      rec_raw[16*j+:16]            = s_sum_r[j][15:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_valid_r) begin
      r_rec_r       <= s_comp_r ? rec_comp : rec_raw;
      r_words_cnt_r <= s_words_cnt_r;
      r_sat_r       <= s_sat_r;
      r_last_r      <= s_last_r;
    end
  end

  // BYTE PACKING
  // The window holds the bytes not yet sent, in 32-bit words. A record is
  // placed behind fewer than four waiting words, so it lands at one of four
  // offsets, and full beats leave from the bottom one per cycle. The job's
  // last beat leaves padded with the zeros above its data.
  logic [WIN_WORDS-1:0][31:0] win_r;
  logic [WIN_WORDS-1:0][31:0] win_shift;
  logic [WIN_WORDS-1:0][31:0] win_rec;
  cnt_t                       fill_r;
  cnt_t                       fill_shift;
  logic                       flush_r;
  logic                       job_sat_r;
  logic                       emit;
  logic                       last_beat;

  assign emit = (fill_r >= cnt_t'(BEAT_WORDS)) || (flush_r && (fill_r != '0));
  assign last_beat = emit && flush_r && (fill_r <= cnt_t'(BEAT_WORDS));

  always_comb begin
    win_shift  = win_r;
    fill_shift = fill_r;
    if (emit) begin
      win_shift  = {{BEAT_WORDS{32'd0}}, win_r[WIN_WORDS-1:BEAT_WORDS]};
      fill_shift = (fill_r > cnt_t'(BEAT_WORDS)) ? fill_r - cnt_t'(BEAT_WORDS) : '0;
    end
    win_rec = '0;
    case (fill_shift[1:0])
      2'd1:    win_rec[REC_WORDS:1] = r_rec_r;
      2'd2:    win_rec[REC_WORDS+1:2] = r_rec_r;
      2'd3:    win_rec[REC_WORDS+2:3] = r_rec_r;
      default: win_rec[REC_WORDS-1:0] = r_rec_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r     <= '0;
      fill_r    <= '0;
      flush_r   <= 1'b0;
      job_sat_r <= 1'b0;
    end else begin
      win_r  <= win_shift | (r_valid_r ? win_rec : '0);
      fill_r <= fill_shift + (r_valid_r ? r_words_cnt_r : '0);
      if (r_valid_r && r_last_r) begin
        flush_r <= 1'b1;
      end else if (last_beat) begin
        flush_r <= 1'b0;
      end
      job_sat_r <= (job_sat_r && !last_beat) || (r_valid_r && r_sat_r);
    end
  end

  assign o_valid = emit;
  assign o_beat  = win_r[BEAT_WORDS-1:0];
  assign o_last  = last_beat;
  assign o_sat   = job_sat_r;

  // SATURATION EVENT, one per RB
  logic sat_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_evt_r <= 1'b0;
    end else begin
      sat_evt_r <= e_valid_r && e_sat_r;
    end
  end

  assign o_sat_evt = sat_evt_r;
  assign o_busy = in_valid_r || m_valid_r || (col_cnt_r != '0) || h_valid_r || e_valid_r ||
                  s_valid_r || r_valid_r || (fill_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_valid_r |-> (fill_shift < cnt_t'(BEAT_WORDS)) && !(flush_r && !last_beat))
  else $error("tba_rxpack_comp: record arrived before the window drained");

  a_record_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_done |-> !h_valid_r && !e_valid_r)
  else $error("tba_rxpack_comp: record overwrote the hold register in use");

  a_comp_whole_rb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (rec_done && m_comp_r) |-> (col_cnt_r == cnt_t'(REC_WORDS - 1)))
  else $error("tba_rxpack_comp: compressed job ended inside an RB");
`endif

endmodule
