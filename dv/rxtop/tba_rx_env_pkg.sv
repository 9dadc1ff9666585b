package tba_rx_env_pkg;
  longint watchdog_at = 400_000;  // cycle limit of the run

  `include "tba_axil_driver.sv"
  `include "tba_pulse_model.sv"
  `include "tba_rx_case.sv"
  `include "tba_rx_adc_driver.sv"
  `include "tba_rx_ddr_model.sv"
  `include "tba_rx_model.sv"
  `include "tba_rx_sw_model.sv"
  `include "tba_rx_coverage.sv"
  `include "tba_rx_scoreboard.sv"
  `include "tba_rx_env.sv"
  `include "tba_rx_tests_prach.sv"
  `include "tba_rx_tests_pool.sv"
  `include "tba_rx_tests_tail.sv"
  `include "tba_rx_tests_ring.sv"
  `include "tba_rx_tests_meter.sv"
  `include "tba_rx_tests_rel.sv"
  `include "tba_rx_tests_win.sv"
  `include "tba_rx_tests.sv"
endpackage
