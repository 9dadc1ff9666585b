// Fronthaul register page: intake settings, the eAxC table and the fronthaul counters.
module tba_fh_regs
  import tba_pkg::*;
  import tba_regs_pkg::*;
  import tba_fh_pkg::*;
#(
    parameter int unsigned N_SOURCE = 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_page_wr_fire,
    input  addr_t                  i_page_wr_addr,
    input  word_t                  i_page_wr_data,
    input  strb_t                  i_page_wr_strb,
    output logic                   o_page_wr_ok,
    input  addr_t                  i_page_rd_addr,
    output word_t                  o_page_rd_data,
    output logic                   o_page_rd_hit,
    output logic    [         1:0] o_page_irq,
    output fh_cfg_t                o_fh_cfg,
    output logic    [N_STREAM-1:0] o_eaxc_wr,
    input  logic                   i_running,
    input  fh_evt_t [N_SOURCE-1:0] i_evt
);

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned INC_W = $clog2(N_SOURCE + 1);
  localparam logic [COUNTER_W-1:0] COUNT_MAX = '1;
  localparam int unsigned EAXC_ENTRY_W = EAXC_W + 1;
  localparam logic [10:0] COMP_RESET = 11'h100;

  function automatic addr_t eaxc_addr(int unsigned s);
    return REG_FH_EAXC_BASE + addr_t'(4 * s);
  endfunction

  function automatic addr_t cnt_addr(int unsigned k);
    return REG_FH_CNT_BASE + addr_t'(4 * k);
  endfunction

  // SETTINGS
  logic [2:0] ctrl_r;  // [0] enable, [1] MAC check, [2] VLAN check
  logic [2:0] ctrl_nxt;
  logic [47:0] mac_r;
  logic [47:0] mac_nxt;
  logic [11:0] vlan_r;
  logic [11:0] vlan_nxt;
  logic [8:0] comp_r;  // [3:0] method, [7:4] width, [8] header in sections
  logic [8:0] comp_nxt;
  logic [EAXC_W-1:0] eaxc_mask_r;
  logic [EAXC_W-1:0] eaxc_mask_nxt;
  logic [N_STREAM-1:0][EAXC_ENTRY_W-1:0] eaxc_r;  // [16] valid, [15:0] eAxC ID
  logic [N_STREAM-1:0][EAXC_ENTRY_W-1:0] eaxc_nxt;
  logic [N_STREAM-1:0] eaxc_wr_r;
  logic [N_STREAM-1:0] eaxc_wr_nxt;
  logic [N_FH_CNT-1:0] count_clr;

  // WRITES
  always_comb begin
    logic clear;  // write-one command bit 0, its byte strobed
    clear         = i_page_wr_strb[0] && i_page_wr_data[0];
    o_page_wr_ok  = 1'b0;
    ctrl_nxt      = ctrl_r;
    mac_nxt       = mac_r;
    vlan_nxt      = vlan_r;
    comp_nxt      = comp_r;
    eaxc_mask_nxt = eaxc_mask_r;
    eaxc_nxt      = eaxc_r;
    eaxc_wr_nxt   = '0;
    count_clr     = '0;

    case (i_page_wr_addr)
      REG_FH_CTRL: begin
        o_page_wr_ok = 1'b1;
        if (i_page_wr_fire) begin
          ctrl_nxt = 3'(merge(word_t'(ctrl_r), i_page_wr_data, i_page_wr_strb));
        end
      end
      REG_FH_MAC_LO: begin
        o_page_wr_ok = 1'b1;
        if (i_page_wr_fire) begin
          mac_nxt[31:0] = merge(mac_r[31:0], i_page_wr_data, i_page_wr_strb);
        end
      end
      REG_FH_MAC_HI: begin
        o_page_wr_ok = 1'b1;
        if (i_page_wr_fire) begin
          mac_nxt[47:32] = 16'(merge(word_t'(mac_r[47:32]), i_page_wr_data, i_page_wr_strb));
        end
      end
      REG_FH_VLAN: begin
        o_page_wr_ok = 1'b1;
        if (i_page_wr_fire) begin
          vlan_nxt = 12'(merge(word_t'(vlan_r), i_page_wr_data, i_page_wr_strb));
        end
      end
      REG_FH_COMP: begin
        o_page_wr_ok = 1'b1;
        if (i_page_wr_fire) begin
          comp_nxt = 9'(merge(word_t'(comp_r), i_page_wr_data, i_page_wr_strb));
        end
      end
      REG_FH_EAXC_MASK: begin
        o_page_wr_ok = 1'b1;
        if (i_page_wr_fire) begin
          eaxc_mask_nxt = EAXC_W'(merge(word_t'(eaxc_mask_r), i_page_wr_data, i_page_wr_strb));
        end
      end
      default: begin
      end
    endcase

    // eAxC table
    for (int unsigned s = 0; s < N_STREAM; s++) begin
      if (i_page_wr_addr == eaxc_addr(s)) begin
        o_page_wr_ok = 1'b1;
        if (i_page_wr_fire) begin
          eaxc_nxt[s] = EAXC_ENTRY_W'(merge(word_t'(eaxc_r[s]), i_page_wr_data, i_page_wr_strb));
          eaxc_wr_nxt[s] = 1'b1;
        end
      end
    end

    // Counter clears
    for (int unsigned k = 0; k < N_FH_CNT; k++) begin
      if (i_page_wr_addr == cnt_addr(k)) begin
        o_page_wr_ok = 1'b1;
        count_clr[k] = i_page_wr_fire && clear;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r      <= '0;
      mac_r       <= '0;
      vlan_r      <= '0;
      comp_r      <= 9'(COMP_RESET);
      eaxc_mask_r <= '1;
      eaxc_r      <= '0;
      eaxc_wr_r   <= '0;
    end else begin
      ctrl_r      <= ctrl_nxt;
      mac_r       <= mac_nxt;
      vlan_r      <= vlan_nxt;
      comp_r      <= comp_nxt;
      eaxc_mask_r <= eaxc_mask_nxt;
      eaxc_r      <= eaxc_nxt;
      eaxc_wr_r   <= eaxc_wr_nxt;
    end
  end

  // SETTINGS OUT
  always_comb begin
    o_fh_cfg            = '0;
    o_fh_cfg.enable     = ctrl_r[0];
    o_fh_cfg.mac_check  = ctrl_r[1];
    o_fh_cfg.vlan_check = ctrl_r[2];
    o_fh_cfg.comp_meth  = comp_r[3:0];
    o_fh_cfg.comp_width = comp_r[7:4];
    o_fh_cfg.comp_hdr   = comp_r[8];
    o_fh_cfg.mac        = mac_r;
    o_fh_cfg.vlan_id    = vlan_r;
    o_fh_cfg.eaxc_mask  = eaxc_mask_r;
    for (int unsigned s = 0; s < N_STREAM; s++) begin
      o_fh_cfg.eaxc[s]       = eaxc_r[s][EAXC_W-1:0];
      o_fh_cfg.eaxc_valid[s] = eaxc_r[s][EAXC_W];
    end
  end

  // The sequence expectation clears with the entry's new value in force
  assign o_eaxc_wr = eaxc_wr_r;

  // COUNT PIPELINE
  // Sources are summed in one stage and accumulated in the next, so an
  // event in cycle n shows in the counter from cycle n + 2.
  logic [N_FH_CNT-1:0][    INC_W-1:0] inc_r;
  logic [N_FH_CNT-1:0][COUNTER_W-1:0] count_r;
  logic [         1:0]                irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r   <= '0;
      count_r <= '0;
      irq_r   <= '0;
    end else begin
      for (int unsigned k = 0; k < N_FH_CNT; k++) begin
        logic [  INC_W-1:0] sum;
        logic [COUNTER_W:0] total;
        sum = '0;
        for (int unsigned s = 0; s < N_SOURCE; s++) begin
          sum = sum + INC_W'(i_evt[s][k]);
        end
        inc_r[k] <= sum;

        total = {1'b0, count_r[k]} + (COUNTER_W + 1)'(inc_r[k]);
        if (count_clr[k]) begin
          count_r[k] <= COUNTER_W'(inc_r[k]);
        end else if (total[COUNTER_W]) begin
          count_r[k] <= COUNT_MAX;
        end else begin
          count_r[k] <= total[COUNTER_W-1:0];
        end
      end
      irq_r[FH_IRQ_MISSING]  <= (inc_r[FH_CNT_MISSING] != '0);
      irq_r[FH_IRQ_OVERFLOW] <= (inc_r[FH_CNT_OVERFLOW] != '0);
    end
  end

  assign o_page_irq = irq_r;

  // READS
  // The page's words are picked by their index, so the read is one 32-way
  // select behind the page decode.
  localparam int unsigned WORD_IDX_W = 5;
  localparam addr_t PAGE_MASK = ~addr_t'(8'h7C);

  logic  [WORD_IDX_W-1:0] rd_idx;
  word_t [          15:0] cnt_words;  // counters padded to a power of two
  logic                   rd_in_page;
  word_t                  rd_word;
  logic                   rd_word_hit;

  assign rd_idx     = i_page_rd_addr[2+:WORD_IDX_W];
  assign rd_in_page = (i_page_rd_addr & PAGE_MASK) == REG_FH_CTRL;

  always_comb begin
    for (int unsigned k = 0; k < 16; k++) begin
      cnt_words[k] = (k < N_FH_CNT) ? count_r[k] : '0;
    end
  end

  always_comb begin
    rd_word     = '0;
    rd_word_hit = 1'b1;
    if (rd_idx >= WORD_IDX_W'(cnt_addr(0) >> 2)) begin
      rd_word     = cnt_words[4'(rd_idx)];
      rd_word_hit = (rd_idx < WORD_IDX_W'(cnt_addr(N_FH_CNT) >> 2));
    end else if (rd_idx >= WORD_IDX_W'(eaxc_addr(0) >> 2)) begin
      rd_word = word_t'(eaxc_r[3'(rd_idx)]);
    end else begin
      case (addr_t'({rd_idx, 2'b00}) | REG_FH_CTRL)
        REG_FH_CTRL:      rd_word = word_t'(ctrl_r);
        REG_FH_MAC_LO:    rd_word = mac_r[31:0];
        REG_FH_MAC_HI:    rd_word = word_t'(mac_r[47:32]);
        REG_FH_VLAN:      rd_word = word_t'(vlan_r);
        REG_FH_COMP:      rd_word = word_t'(comp_r);
        REG_FH_EAXC_MASK: rd_word = word_t'(eaxc_mask_r);
        REG_FH_STATUS:    rd_word = word_t'(ctrl_r[0] && i_running);
        default:          rd_word_hit = 1'b0;
      endcase
    end
  end

  assign o_page_rd_hit  = rd_in_page && rd_word_hit;
  assign o_page_rd_data = o_page_rd_hit ? rd_word : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (cnt_addr(N_FH_CNT - 1) <= REG_FH_PAGE_LAST)
    else $fatal(1, "tba_fh_regs: counters run past the page");
  end

  a_write_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_page_wr_ok |-> (i_page_wr_addr >= REG_FH_CTRL) &&
                   (i_page_wr_addr <= REG_FH_PAGE_LAST))
  else $error("tba_fh_regs: write accepted outside the page at 0x%03h", i_page_wr_addr);

  a_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_page_rd_hit |-> (o_page_rd_data == '0))
  else $error("tba_fh_regs: read data without a hit");

  a_status_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_page_wr_addr == REG_FH_STATUS) |-> !o_page_wr_ok)
  else $error("tba_fh_regs: write to FH_STATUS accepted");

  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !count_clr[FH_CNT_RECEIVED] && (count_r[FH_CNT_RECEIVED] == COUNT_MAX) |=>
                   (count_r[FH_CNT_RECEIVED] == COUNT_MAX))
  else $error("tba_fh_regs: FH_RECEIVED wrapped");

  a_eaxc_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_eaxc_wr |-> $past(i_page_wr_fire))
  else $error("tba_fh_regs: eAxC write pulse without a write");
`endif

endmodule
