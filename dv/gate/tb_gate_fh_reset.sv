`timescale 1ns / 1ps

// Synthesized fronthaul build from unknown state: every control output is known through each reset.
module tb_gate_fh_reset;
  import tba_pkg::*;

  localparam realtime PERIOD = 2.034ns;
  localparam realtime FH_PERIOD = 2.56ns;  // 390.625 MHz, unrelated to the core clock
  localparam int unsigned RESET_CYCLES = 32;
  localparam int unsigned SETTLE_CYCLES = 8;  // reset cycles before outputs are judged
  localparam int unsigned IDLE_CYCLES = 2000;
  localparam int unsigned ALONE_CYCLES = 200;  // checks around each reset alone
  localparam int unsigned N_CHECKS = (RESET_CYCLES - SETTLE_CYCLES) + IDLE_CYCLES
      + 2 * (RESET_CYCLES + ALONE_CYCLES);
  localparam int unsigned WATCHDOG_CYCLES = N_CHECKS + 4 * RESET_CYCLES + 200;

  logic                   clk;
  logic                   rst_n;
  logic                   fh_clk;
  logic                   fh_rst_n;

  // PORTS
  logic                   axil_awready;
  logic                   axil_wready;
  logic                   axil_bvalid;
  logic [            1:0] axil_bresp;
  logic                   axil_arready;
  logic                   axil_rvalid;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [            1:0] axil_rresp;
  logic                   dac_valid;
  logic [   N_ANT*32-1:0] dac_iq;
  logic                   irq;

  tba_fh_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr ('0),
      .i_axil_awprot ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (1'b1),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .i_axil_araddr ('0),
      .i_axil_arprot ('0),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .i_fh_clk      (fh_clk),
      .i_fh_rst_n    (fh_rst_n),
      .i_fh_tvalid   (1'b0),
      .i_fh_tdata    ('0),
      .i_fh_tkeep    ('0),
      .i_fh_tlast    (1'b0),
      .i_fh_tuser    (1'b0),
      .i_frame_pulse (1'b0),
      .o_dac_valid   (dac_valid),
      .o_dac_iq      (dac_iq),
      .o_irq         (irq)
  );

  // CONTROL OUTPUTS
  localparam int unsigned N_CONTROL = 7;
  logic [N_CONTROL-1:0] control;
  string control_names[N_CONTROL] = '{
      "o_axil_awready",
      "o_axil_wready",
      "o_axil_bvalid",
      "o_axil_arready",
      "o_axil_rvalid",
      "o_dac_valid",
      "o_irq"
  };

  assign control = {irq, dac_valid, axil_rvalid, axil_arready, axil_bvalid, axil_wready, axil_awready};

  // CLOCKS AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    fh_clk = 1'b0;
    #(0.37ns);
    forever #(FH_PERIOD / 2) fh_clk = ~fh_clk;
  end

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // CHECKS
  int unsigned unknown_data_bits;
  tba_gate_check_pkg::control_check #(N_CONTROL) check;

  task automatic run_checks(int unsigned count, string phase);
    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      check.check_known(control, phase, cycle);
    end
  endtask

  // Both resets from unknown state, then each reset alone while the other
  // side runs. The stream side's reset is driven on its own clock.
  initial begin
    check = new(control_names);
    cycle = 0;
    rst_n = 1'b0;
    fh_rst_n = 1'b0;

    repeat (SETTLE_CYCLES) @(posedge clk);
    run_checks(RESET_CYCLES - SETTLE_CYCLES, "in both resets");
    @(negedge fh_clk);
    fh_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    run_checks(IDLE_CYCLES, "after both resets");

    rst_n = 1'b0;
    run_checks(RESET_CYCLES, "in the core reset alone");
    rst_n = 1'b1;
    run_checks(ALONE_CYCLES, "after the core reset alone");

    @(negedge fh_clk);
    fh_rst_n = 1'b0;
    fork
      repeat (RESET_CYCLES + 1) @(negedge fh_clk);
      run_checks(RESET_CYCLES, "in the stream reset alone");
    join
    fh_rst_n = 1'b1;
    run_checks(ALONE_CYCLES, "after the stream reset alone");

    // Data outputs are reported, not judged
    $display("unknown data output bits at the end:");
    unknown_data_bits = 0;
    for (int ant = 0; ant < N_ANT; ant++) begin
      unknown_data_bits += tba_gate_check_pkg::count_unknown($sformatf("o_dac_iq[%0d]", ant),
                                                             128'(dac_iq[ant*32+:32]), 32);
    end
    unknown_data_bits += tba_gate_check_pkg::count_unknown(
        "o_axil_rdata", 128'(axil_rdata), AXIL_DATA_W
    );
    $display("unknown data output bits in all: %0d", unknown_data_bits);

    check.finish(N_CHECKS);
    $finish;
  end

endmodule
