// Window and pulse tables of the register file and their load after a commit.
module tba_regs_tbl
  import tba_pkg::*;
  import tba_regs_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_wr_fire,
    input  addr_t   i_wr_addr,
    input  word_t   i_wr_data,
    input  strb_t   i_wr_strb,
    output logic    o_wr_ok,
    output logic    o_wr_hold,
    input  addr_t   i_rd_addr,
    output word_t   o_rd_data,
    output logic    o_rd_hit,
    input  logic    i_commit,
    output tbl_wr_t o_tbl_wr
);

  // CONSTANTS
  localparam int unsigned WIN_W = 16;
  localparam int unsigned PULSE_W = 32;
  localparam logic [TAP_W-1:0] TAP_LAST = TAP_W'(WIN_TAPS - 1);

  typedef logic [N_CAR-1:0][WIN_TAPS-1:0][WIN_W-1:0] win_table_t;
  typedef logic [PULSE_TAPS-1:0][PULSE_W-1:0] pulse_table_t;

  // TABLES
  win_table_t               win_r;
  win_table_t               win_nxt;
  pulse_table_t             pulse_r;
  pulse_table_t             pulse_nxt;
  logic                     table_addr;

  // LOAD
  logic                     load_busy_r;
  logic                     load_busy_nxt;
  tbl_id_e                  load_id_r;
  tbl_id_e                  load_id_nxt;
  logic         [TAP_W-1:0] load_tap_r;
  logic         [TAP_W-1:0] load_tap_nxt;
  tbl_wr_t                  tbl_wr_r;
  tbl_wr_t                  tbl_wr_nxt;

  // WRITE HOLD
  // A table write waits in the AXI holding registers from the commit cycle
  // to the last table read, so every word sent is the value at the commit.
  always_comb begin
    table_addr = pulse_block(i_wr_addr);
    for (int unsigned c = 0; c < N_CAR; c++) begin
      table_addr = table_addr || win_block(i_wr_addr, addr_t'(c));
    end
  end

  assign o_wr_hold = table_addr && (i_commit || load_busy_r);

  // TABLE WRITES
  always_comb begin
    logic [TAP_W-1:0] tap;
    tap       = i_wr_addr[2+:TAP_W];
    o_wr_ok   = 1'b0;
    win_nxt   = win_r;
    pulse_nxt = pulse_r;
    if (i_wr_fire) begin
      for (int unsigned c = 0; c < N_CAR; c++) begin
        if (win_block(i_wr_addr, addr_t'(c))) begin
          o_wr_ok = 1'b1;
          win_nxt[c][tap] = WIN_W'(merge(word_t'(win_r[c][tap]), i_wr_data, i_wr_strb));
        end
      end
      if (pulse_block(i_wr_addr)) begin
        o_wr_ok = 1'b1;
        pulse_nxt[tap] = merge(pulse_r[tap], i_wr_data, i_wr_strb);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r   <= '0;
      pulse_r <= '0;
    end else begin
      win_r   <= win_nxt;
      pulse_r <= pulse_nxt;
    end
  end

  // LOAD SEQUENCE
  always_comb begin
    load_busy_nxt = load_busy_r;
    load_id_nxt   = load_id_r;
    load_tap_nxt  = load_tap_r;
    if (load_busy_r) begin
      load_tap_nxt = load_tap_r + TAP_W'(1);
      if (load_tap_r == TAP_LAST) begin
        case (load_id_r)
          TBL_WIN0: load_id_nxt = TBL_WIN1;
          TBL_WIN1: load_id_nxt = TBL_PULSE;
          default:  load_busy_nxt = 1'b0;
        endcase
      end
    end

    // A commit during a load starts it again from the first window tap
    if (i_commit) begin
      load_busy_nxt = 1'b1;
      load_id_nxt   = TBL_WIN0;
      load_tap_nxt  = '0;
    end
  end

  always_comb begin
    tbl_wr_nxt = '0;
    if (load_busy_r) begin
      tbl_wr_nxt.valid = 1'b1;
      tbl_wr_nxt.id    = load_id_r;
      tbl_wr_nxt.tap   = load_tap_r;
      tbl_wr_nxt.last  = load_tap_r == TAP_LAST;
      if (load_id_r == TBL_PULSE) begin
        tbl_wr_nxt.data = pulse_r[load_tap_r];
      end else begin
        tbl_wr_nxt.data = 32'(win_r[load_id_r[0]][load_tap_r]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r <= 1'b0;
      load_id_r   <= TBL_WIN0;
      load_tap_r  <= '0;
      tbl_wr_r    <= '0;
    end else begin
      load_busy_r <= load_busy_nxt;
      load_id_r   <= load_id_nxt;
      load_tap_r  <= load_tap_nxt;
      tbl_wr_r    <= tbl_wr_nxt;
    end
  end

  assign o_tbl_wr = tbl_wr_r;

  // READ GROUP
  always_comb begin
    logic [TAP_W-1:0] tap;
    tap       = i_rd_addr[2+:TAP_W];
    o_rd_data = '0;
    o_rd_hit  = 1'b0;
    for (int unsigned c = 0; c < N_CAR; c++) begin
      if (win_block(i_rd_addr, addr_t'(c))) begin
        o_rd_data = word_t'(win_r[c][tap]);
        o_rd_hit  = 1'b1;
      end
    end
    if (pulse_block(i_rd_addr)) begin
      o_rd_data = pulse_r[tap];
      o_rd_hit  = 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_table_write_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_commit || load_busy_r) && i_wr_fire |-> !table_addr);
  a_load_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |=> ##1 o_tbl_wr.valid && o_tbl_wr.id == TBL_WIN0 && o_tbl_wr.tap == '0);
  a_load_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_wr.valid && !o_tbl_wr.last && !$past(
      i_commit
  ) |=> o_tbl_wr.valid && o_tbl_wr.id == $past(
      o_tbl_wr.id
  ) && o_tbl_wr.tap == $past(
      o_tbl_wr.tap
  ) + TAP_W'(1));
  a_load_next_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_wr.valid && o_tbl_wr.last && o_tbl_wr.id != TBL_PULSE && !$past(
      i_commit
  ) |=> o_tbl_wr.valid && o_tbl_wr.tap == '0 && o_tbl_wr.id == tbl_id_e'($past(
      o_tbl_wr.id
  ) + 2'd1));
  a_load_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_wr.valid && o_tbl_wr.last && o_tbl_wr.id == TBL_PULSE && !$past(
      i_commit
  ) |=> !o_tbl_wr.valid);
  a_last_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_wr.valid |-> o_tbl_wr.last == (o_tbl_wr.tap == TAP_LAST) && o_tbl_wr.id != 2'd3);
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tbl_wr.valid |-> o_tbl_wr == '0);
`endif

endmodule
