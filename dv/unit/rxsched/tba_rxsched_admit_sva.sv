// Admission checker of a unit that pushes into a receive scheduler queue: promised entries within the free ones, a push per promise.
module tba_rxsched_admit_sva #(
    parameter int unsigned DEPTH = 16,
    parameter string       NAME  = "unit"
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_flush,  // the scheduler's flush
    input logic [                3:0] i_admit,  // entries promised in this cycle
    input logic [$clog2(DEPTH+1)-1:0] i_room,
    input logic                       i_push
);

  localparam int unsigned ROOM_W = $clog2(DEPTH + 1);

  // PROMISE COUNT
  // The unit sees the flush a cycle late. A push in that cycle keeps its
  // entry, every other promise is dropped.
  logic              flush_d_r;
  logic              pushed_r;
  logic [ROOM_W+1:0] promised_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_d_r  <= 1'b0;
      pushed_r   <= 1'b0;
      promised_r <= '0;
    end else begin
      flush_d_r <= i_flush;
      pushed_r  <= i_push;
      if (flush_d_r) begin
        promised_r <= (ROOM_W + 2)'(i_push);
      end else begin
        promised_r <= promised_r - (ROOM_W + 2)'(pushed_r) + (ROOM_W + 2)'(i_admit);
      end
    end
  end

  a_env_admit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_admit != '0) |-> (!flush_d_r && ((ROOM_W + 2)'(i_room) >= promised_r + (ROOM_W + 2)'(i_admit))))
  else
    $error("%s: %0d entries promised beside %0d with %0d free", NAME, i_admit, promised_r, i_room);

  a_env_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (promised_r > (ROOM_W + 2)'(pushed_r)))
  else $error("%s: job pushed without a promised entry", NAME);

endmodule
