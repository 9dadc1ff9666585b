// Beat FIFO in two register-file banks, with a tail that stays unreadable until committed.
module tba_rxpack_fifo #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    input logic i_commit,  // entries pushed so far, this cycle's included, become readable
    input logic i_drop,  // entries not yet committed, this cycle's included, are lost
    output logic [$clog2(DEPTH):0] o_level,  // entries held, committed or not
    output logic o_valid,
    output logic [WIDTH-1:0] o_data,
    input logic i_ready
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned ROW_W = $clog2(DEPTH) - 1;
  localparam int unsigned ROWS = DEPTH / 2;

  // POINTERS
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] commit_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;  // next entry read from the banks
  logic [PTR_W-1:0] level_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic             push_kept;
  logic             pop;

  assign push_kept = i_push && !i_drop;
  assign pop = o_valid && i_ready;
  assign wr_ptr_nxt = i_drop ? commit_ptr_r : wr_ptr_r + PTR_W'(push_kept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      commit_ptr_r <= '0;
      level_r      <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      if (i_commit && !i_drop) commit_ptr_r <= wr_ptr_nxt;
      level_r <= level_r + (wr_ptr_nxt - wr_ptr_r) - PTR_W'(pop);
    end
  end

  // BANKS, even entries in bank 0
  logic [1:0]            bank_we;
  logic [1:0]            bank_re;
  logic [1:0][WIDTH-1:0] bank_rdata;
  logic                  rd_issue;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_we[bank] = push_kept && (wr_ptr_r[0] == 1'(bank));
    assign bank_re[bank] = rd_issue && (rd_ptr_r[0] == 1'(bank));

    tba_ram_2p #(
        .DEPTH(ROWS),
        .WIDTH(WIDTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (bank_we[bank]),
        .i_waddr(wr_ptr_r[ROW_W:1]),
        .i_wdata(i_data),
        .i_re   (bank_re[bank]),
        .i_raddr(rd_ptr_r[ROW_W:1]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // OUTPUT STAGE
  // Two output registers cover the bank read latency, so a beat can leave
  // every cycle.
  logic [1:0][WIDTH-1:0] out_r;
  logic [1:0]            out_cnt_r;
  logic                  out_head_r;
  logic                  rd_pend_r;
  logic                  rd_bank_r;
  logic [1:0]            out_room;

  assign out_room = 2'd2 - out_cnt_r - 2'(rd_pend_r) + 2'(pop);
  assign rd_issue = (commit_ptr_r != rd_ptr_r) && (out_room != 2'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r   <= '0;
      rd_pend_r  <= 1'b0;
      rd_bank_r  <= 1'b0;
      out_cnt_r  <= '0;
      out_head_r <= 1'b0;
    end else begin
      if (rd_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      rd_pend_r <= rd_issue;
      rd_bank_r <= rd_ptr_r[0];
      out_cnt_r <= out_cnt_r + 2'(rd_pend_r) - 2'(pop);
      if (pop) out_head_r <= !out_head_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pend_r) out_r[out_head_r^out_cnt_r[0]] <= bank_rdata[rd_bank_r];
  end

  assign o_valid = (out_cnt_r != 2'd0);
  assign o_data  = out_r[out_head_r];
  assign o_level = level_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "tba_rxpack_fifo: depth %0d is not a power of two", DEPTH);
  end

  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push_kept |-> (level_r < PTR_W'(DEPTH)) || pop)
  else $error("tba_rxpack_fifo: push into a full FIFO");

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= PTR_W'(DEPTH))
  else $error("tba_rxpack_fifo: level %0d above the depth", level_r);

  a_out_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_cnt_r + 2'(rd_pend_r)) <= 2'd2)
  else $error("tba_rxpack_fifo: output stage overrun");
`endif

endmodule
