// Job FIFO of the receive scheduler: a register file with the head held in its read register.
module tba_rxsched_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 64
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_push_data,
    output logic                       o_valid,
    output logic [          WIDTH-1:0] o_data,
    input  logic                       i_pop,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // STORE
  // Entries wait in the register file until the head is free, and the head
  // is the file's own read register, so the output needs no extra copy.
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] stored_r;
  logic             head_valid_r;
  logic             fetch;

  assign fetch = (stored_r != '0) && (!head_valid_r || i_pop);

  tba_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push_data),
      .i_re   (fetch),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_data)
  );

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (fetch) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (i_push && !fetch) begin
        stored_r <= stored_r + 1'b1;
      end else if (fetch && !i_push) begin
        stored_r <= stored_r - 1'b1;
      end
      if (fetch) begin
        head_valid_r <= 1'b1;
      end else if (i_pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  assign o_valid = head_valid_r;
  assign o_count = stored_r + CNT_W'(head_valid_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $fatal(1, "tba_rxsched_fifo: depth %0d is not a power of two", DEPTH);
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> ((32'(o_count) < DEPTH) || i_pop))
  else $error("tba_rxsched_fifo: push into a full queue of %0d", DEPTH);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r)
  else $error("tba_rxsched_fifo: pop of an empty queue");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_valid_r && !i_pop) |=> $stable(
      o_data
  ))
  else $error("tba_rxsched_fifo: head changed without a pop");
`endif

endmodule
