`timescale 1ns / 1ps

interface tba_adc_if (
    input logic clk
);
  logic             valid;
  logic [3:0][31:0] iq;  // antenna a in iq[a]
endinterface
