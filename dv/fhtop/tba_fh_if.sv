`timescale 1ns / 1ps

interface tba_fh_if;
  logic        clk;
  logic        rst_n;
  logic        tvalid;
  logic [63:0] tdata;
  logic [7:0]  tkeep;
  logic        tlast;
  logic        tuser;
  bit          keep_fault;  // the frame on the port breaks a TKEEP rule on purpose
  real         half_ns = 1.28;
  real         phase_ns;
  bit          start_clk;

  initial begin
    clk = 1'b0;
    wait (start_clk);
    #(phase_ns);
    forever #(half_ns) clk = ~clk;
  end
endinterface
