`timescale 1ns / 1ps

interface tba_ctl_if (
    input logic clk
);
  logic                 rst_n;
  logic                 frame_pulse;
  logic                 dac_valid;
  logic [3:0][31:0]     dac_iq;
  logic                 irq;
  longint               cycle;  // cycle number of the current clock period

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface

interface tba_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
endinterface

interface tba_axi_if (
    input logic clk
);
  logic         arvalid;
  logic         arready;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic [1:0]   arid;
  logic [3:0]   arcache;
  logic [2:0]   arprot;
  logic         rvalid;
  logic         rready;
  logic [127:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic [1:0]   rid;
  logic         awvalid;
  logic         awready;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic [1:0]   awid;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [15:0]  wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [1:0]   bresp;
  logic [1:0]   bid;
endinterface
