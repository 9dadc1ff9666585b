// Job starts at the scheduler's FFT port, noted for the PRACH tail test.
module tba_rx_tail_watch
  import tba_rx_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_job_valid,
    input rx_job_t i_job,
    input logic    i_job_ready
);
  import tba_rx_tail_pkg::*;

  longint cycle = 0;  // as the testbench's cycle count
  logic   held = 1'b0;  // the output register kept its job from the cycle before

  always @(posedge i_clk) begin
    if (on && i_rst_n === 1'b1) begin
      if (i_job_valid === 1'b1 && !held) offers.push_back(note(cycle, i_job));
      if (i_job_valid === 1'b1 && i_job_ready === 1'b1) takes.push_back(cycle);
    end
    held <= i_rst_n === 1'b1 && i_job_valid === 1'b1 && i_job_ready !== 1'b1;
    cycle <= cycle + 1;
  end
endmodule

bind tba_rxsched tba_rx_tail_watch u_tail_watch (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_job_valid(o_job_valid),
    .i_job      (o_job),
    .i_job_ready(i_job_ready)
);
