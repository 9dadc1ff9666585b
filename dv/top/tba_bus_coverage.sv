module tba_bus_coverage
  import tba_pkg::*;
(
    tba_ctl_if  ctl,
    tba_axil_if axil,
    tba_axi_if  axi
);
  localparam int LATENCY_2US = 983;  // cycles in 2 us at 491.52 MHz, rounded up

  wire clk = ctl.clk;
  wire rst_n = ctl.rst_n === 1'b1;
  wire ar_take = rst_n && axi.arvalid === 1'b1 && axi.arready === 1'b1;
  wire r_take = rst_n && axi.rvalid === 1'b1 && axi.rready === 1'b1;
  wire r_last = r_take && axi.rlast === 1'b1;
  wire b_take = rst_n && axi.bvalid === 1'b1 && axi.bready === 1'b1;

  int     reads_open;
  longint requested[4][$];
  bit     first_beat[4];
  longint latency;

  // COVERGROUPS
  covergroup cg_reads_open @(posedge clk iff ar_take);
    after_request: coverpoint reads_open + 1 {
      bins one = {1};
      bins two_to_seven = {[2:7]};
      bins eight = {8};
    }
  endgroup

  covergroup cg_read_latency;
    first_beat: coverpoint latency {
      bins below_256 = {[0:255]};
      bins below_2us = {[256 : LATENCY_2US - 1]};
      bins at_least_2us = {[LATENCY_2US:$]};
    }
  endgroup

  covergroup cg_read_resp @(posedge clk iff r_take);
    id: coverpoint axi.rid {
      bins desc = {AXI_ID_DESC};
      bins grid = {AXI_ID_GRID};
    }
    resp: coverpoint axi.rresp {
      bins okay = {2'b00};
      bins slverr = {2'b10};
    }
    id_x_resp: cross id, resp;
  endgroup

  covergroup cg_write_resp @(posedge clk iff b_take);
    resp: coverpoint axi.bresp {
      bins okay = {2'b00};
      bins slverr = {2'b10};
    }
  endgroup

  cg_reads_open   reads_open_cov = new();
  cg_read_latency read_latency_cov = new();
  cg_read_resp    read_resp_cov = new();
  cg_write_resp   write_resp_cov = new();

  // READS IN FLIGHT AND LATENCY
  // Bursts of one ID come back in order, so a queue of request cycles per ID
  // gives the latency of each burst's first beat.
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= 0;
      foreach (requested[i]) requested[i].delete();
      first_beat <= '{default: 1'b1};
    end else begin
      reads_open <= reads_open + int'(ar_take) - int'(r_last);
      if (ar_take) requested[axi.arid].push_back(ctl.cycle);
      if (r_take) begin
        if (first_beat[axi.rid] && requested[axi.rid].size() > 0) begin
          latency = ctl.cycle - requested[axi.rid][0];
          read_latency_cov.sample();
        end
        first_beat[axi.rid] <= axi.rlast === 1'b1;
        if (axi.rlast === 1'b1 && requested[axi.rid].size() > 0) void'(requested[axi.rid].pop_front());
      end
    end
  end

  // COVER PROPERTIES
  // RVALID dropped inside a grid burst
  r_grid_gap: cover property (@(posedge clk)
      r_take && axi.rid === AXI_ID_GRID && axi.rlast !== 1'b1 ##1 rst_n && axi.rvalid !== 1'b1);

  // block reset entered with reads of DDR in flight
  reset_mid_traffic: cover property (@(posedge clk) rst_n && reads_open > 0 ##1 !rst_n);

  // register read offered in the first cycle after reset and answered
  reset_first_cycle_read: cover property (@(posedge clk)
      !rst_n ##1 rst_n && axil.arvalid === 1'b1 ##[0:64] axil.rvalid === 1'b1 && axil.rready === 1'b1);
endmodule
