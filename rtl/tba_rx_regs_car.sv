// Shadow registers of one receive carrier.
module tba_rx_regs_car
  import tba_pkg::*;
  import tba_rx_pkg::*;
  import tba_regs_pkg::*;
#(
    parameter addr_t BASE = RX_REG_CAR_BASE
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_wr_fire,
    input  addr_t                             i_wr_addr,
    input  word_t                             i_wr_data,
    input  strb_t                             i_wr_strb,
    output logic                              o_wr_ok,
    input  addr_t                             i_rd_addr,
    output word_t                             o_rd_data,
    output logic                              o_rd_hit,
    output logic                              o_en,
    output logic       [      RB_W-1:0]       o_n_rb,
    output logic                              o_comp,
    output logic       [N_SUBFRAME-1:0]       o_cp_ext_mask,
    output logic       [          10:0]       o_fft_shift,
    output logic       [ FFT_ADV_W-1:0]       o_fft_adv,
    output logic       [          31:0]       o_nco_freq,
    output logic       [     N_ANT-1:0][15:0] o_gain,         // antenna a, stream 2a + c
    output prach_cfg_t                        o_prach
);

  // CONSTANTS
  localparam int unsigned OFFSET_W = $clog2(RX_REG_CAR_STRIDE);
  localparam int unsigned WORD_W = OFFSET_W - 2;
  localparam addr_t BLOCK_MASK = ~(RX_REG_CAR_STRIDE - addr_t'(1));
  localparam int unsigned CTRL_RB = 8;  // CTRL field positions
  localparam int unsigned CTRL_COMP = 16;
  localparam int unsigned PRACH_SF = 16;  // PRACH_CTRL subframe mask

  typedef logic [WORD_W-1:0] word_sel_t;

  localparam word_sel_t W_CTRL = RX_CAR_CTRL[OFFSET_W-1:2];
  localparam word_sel_t W_CP_MASK = RX_CAR_CP_MASK[OFFSET_W-1:2];
  localparam word_sel_t W_FFT_SHIFT = RX_CAR_FFT_SHIFT[OFFSET_W-1:2];
  localparam word_sel_t W_FFT_ADV = RX_CAR_FFT_ADV[OFFSET_W-1:2];
  localparam word_sel_t W_NCO_FREQ = RX_CAR_NCO_FREQ[OFFSET_W-1:2];
  localparam word_sel_t W_GAIN0 = RX_CAR_GAIN0[OFFSET_W-1:2];
  localparam word_sel_t W_PRACH_CTRL = RX_CAR_PRACH_CTRL[OFFSET_W-1:2];
  localparam word_sel_t W_PRACH_NCO = RX_CAR_PRACH_NCO[OFFSET_W-1:2];
  localparam word_sel_t W_PRACH_SHIFT = RX_CAR_PRACH_SHIFT[OFFSET_W-1:2];

  function automatic word_t ctrl_word(logic en, logic [RB_W-1:0] n_rb, logic comp);
    word_t word;
    word                = '0;
    word[0]             = en;
    word[CTRL_RB+:RB_W] = n_rb;
    word[CTRL_COMP]     = comp;
    return word;
  endfunction

  function automatic word_t prach_word(logic en, logic [2:0] format, logic even_only,
                                       logic [N_SUBFRAME-1:0] sf_mask);
    word_t word;
    word                       = '0;
    word[0]                    = en;
    word[3:1]                  = format;
    word[4]                    = even_only;
    word[PRACH_SF+:N_SUBFRAME] = sf_mask;
    return word;
  endfunction

  // REGISTER STATE
  logic en_r;
  logic en_nxt;
  logic [RB_W-1:0] n_rb_r;
  logic [RB_W-1:0] n_rb_nxt;
  logic comp_r;
  logic comp_nxt;
  logic [N_SUBFRAME-1:0] cp_ext_r;
  logic [N_SUBFRAME-1:0] cp_ext_nxt;
  logic [10:0] fft_shift_r;
  logic [10:0] fft_shift_nxt;
  logic [FFT_ADV_W-1:0] fft_adv_r;
  logic [FFT_ADV_W-1:0] fft_adv_nxt;
  logic [31:0] nco_r;
  logic [31:0] nco_nxt;
  logic [N_ANT-1:0][15:0] gain_r;
  logic [N_ANT-1:0][15:0] gain_nxt;
  prach_cfg_t prach_r;
  prach_cfg_t prach_nxt;

  // DECODE
  logic wr_here;
  word_sel_t wr_word;
  word_sel_t rd_word;

  assign wr_here = i_wr_fire && ((i_wr_addr & BLOCK_MASK) == BASE);
  assign wr_word = i_wr_addr[OFFSET_W-1:2];
  assign rd_word = i_rd_addr[OFFSET_W-1:2];

  // WRITES
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    word_t merged;  // bits outside the fields are dropped
    /* verilator lint_on UNUSEDSIGNAL */

    o_wr_ok       = 1'b0;
    en_nxt        = en_r;
    n_rb_nxt      = n_rb_r;
    comp_nxt      = comp_r;
    cp_ext_nxt    = cp_ext_r;
    fft_shift_nxt = fft_shift_r;
    fft_adv_nxt   = fft_adv_r;
    nco_nxt       = nco_r;
    gain_nxt      = gain_r;
    prach_nxt     = prach_r;
    merged        = '0;

    if (wr_here) begin
      o_wr_ok = 1'b1;
      unique case (wr_word)
        W_CTRL: begin
          merged   = merge(ctrl_word(en_r, n_rb_r, comp_r), i_wr_data, i_wr_strb);
          en_nxt   = merged[0];
          n_rb_nxt = merged[CTRL_RB+:RB_W];
          comp_nxt = merged[CTRL_COMP];
        end
        W_CP_MASK: begin
          merged     = merge(word_t'(cp_ext_r), i_wr_data, i_wr_strb);
          cp_ext_nxt = merged[N_SUBFRAME-1:0];
        end
        W_FFT_SHIFT: begin
          merged        = merge(word_t'(fft_shift_r), i_wr_data, i_wr_strb);
          fft_shift_nxt = merged[10:0];
        end
        W_FFT_ADV: begin
          merged      = merge(word_t'(fft_adv_r), i_wr_data, i_wr_strb);
          fft_adv_nxt = merged[FFT_ADV_W-1:0];
        end
        W_NCO_FREQ: begin
          nco_nxt = merge(nco_r, i_wr_data, i_wr_strb);
        end
        W_PRACH_CTRL: begin
          merged = merge(
            prach_word(
              prach_r.en, prach_r.format, prach_r.even_only, prach_r.sf_mask
            ),
            i_wr_data,
            i_wr_strb
          );
          prach_nxt.en = merged[0];
          prach_nxt.format = merged[3:1];
          prach_nxt.even_only = merged[4];
          prach_nxt.sf_mask = merged[PRACH_SF+:N_SUBFRAME];
        end
        W_PRACH_NCO: begin
          prach_nxt.nco_freq = merge(prach_r.nco_freq, i_wr_data, i_wr_strb);
        end
        W_PRACH_SHIFT: begin
          merged              = merge(word_t'(prach_r.fft_shift), i_wr_data, i_wr_strb);
          prach_nxt.fft_shift = merged[10:0];
        end
        default: begin
          o_wr_ok = 1'b0;
          for (int unsigned a = 0; a < N_ANT; a++) begin
            if (wr_word == W_GAIN0 + word_sel_t'(a)) begin
              o_wr_ok     = 1'b1;
              merged      = merge(word_t'(gain_r[a]), i_wr_data, i_wr_strb);
              gain_nxt[a] = merged[15:0];
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r        <= 1'b0;
      n_rb_r      <= RB_W'(MAX_RB);
      comp_r      <= 1'b0;
      cp_ext_r    <= '0;
      fft_shift_r <= RX_FFT_SHIFT_DEFAULT;
      fft_adv_r   <= '0;
      nco_r       <= '0;
      gain_r      <= {N_ANT{16'h8000}};
      prach_r     <= '0;
    end else begin
      en_r        <= en_nxt;
      n_rb_r      <= n_rb_nxt;
      comp_r      <= comp_nxt;
      cp_ext_r    <= cp_ext_nxt;
      fft_shift_r <= fft_shift_nxt;
      fft_adv_r   <= fft_adv_nxt;
      nco_r       <= nco_nxt;
      gain_r      <= gain_nxt;
      prach_r     <= prach_nxt;
    end
  end

  // READS
  always_comb begin
    logic gain_hit;
    gain_hit  = 1'b0;
    o_rd_data = '0;
    o_rd_hit  = (i_rd_addr & BLOCK_MASK) == BASE;
    unique case (rd_word)
      W_CTRL: o_rd_data = ctrl_word(en_r, n_rb_r, comp_r);
      W_CP_MASK: o_rd_data = word_t'(cp_ext_r);
      W_FFT_SHIFT: o_rd_data = word_t'(fft_shift_r);
      W_FFT_ADV: o_rd_data = word_t'(fft_adv_r);
      W_NCO_FREQ: o_rd_data = nco_r;
      W_PRACH_CTRL:
      o_rd_data = prach_word(prach_r.en, prach_r.format, prach_r.even_only, prach_r.sf_mask);
      W_PRACH_NCO: o_rd_data = prach_r.nco_freq;
      W_PRACH_SHIFT: o_rd_data = word_t'(prach_r.fft_shift);
      default: begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          if (rd_word == W_GAIN0 + word_sel_t'(a)) begin
            o_rd_data = word_t'(gain_r[a]);
            gain_hit  = 1'b1;
          end
        end
        o_rd_hit = o_rd_hit && gain_hit;
      end
    endcase
    if (!o_rd_hit) begin
      o_rd_data = '0;
    end
  end

  // OUTPUTS
  assign o_en          = en_r;
  assign o_n_rb        = n_rb_r;
  assign o_comp        = comp_r;
  assign o_cp_ext_mask = cp_ext_r;
  assign o_fft_shift   = fft_shift_r;
  assign o_fft_adv     = fft_adv_r;
  assign o_nco_freq    = nco_r;
  assign o_gain        = gain_r;
  assign o_prach       = prach_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_ok |-> wr_here);
  a_held_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_here |=> $stable(
      {en_r, n_rb_r, comp_r, cp_ext_r, fft_shift_r, fft_adv_r, nco_r, gain_r, prach_r}
  ));
`endif

endmodule
