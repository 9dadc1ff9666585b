package tba_fh_env_pkg;
  int     tb_errors;              // errors found by the checkers in tb_fh_top
  longint watchdog_at = 400_000;  // cycle limit of the run

  // classes of the DMA build's environment
  `include "tba_cfg.sv"
  `include "tba_ddr_model.sv"
  `include "tba_axil_driver.sv"
  `include "tba_pulse_model.sv"
  `include "tba_dac_monitor.sv"
  `include "tba_ref_model.sv"
  `include "tba_sw_model.sv"
  `include "tba_coverage.sv"
  `include "tba_scoreboard.sv"
  `include "tba_capture.sv"
  `include "tba_env.sv"
  `include "tba_test_base.sv"
  `include "tba_tests_regmap.sv"

  // fronthaul ingress
  `include "tba_fh_cfg.sv"
  `include "tba_fh_frame.sv"
  `include "tba_fh_driver.sv"
  `include "tba_fh_coverage.sv"
  `include "tba_fh_model.sv"
  `include "tba_fh_du.sv"
  `include "tba_fh_env.sv"
  `include "tba_fh_regmap.sv"
  `include "tba_fh_tests.sv"
endpackage
