package tba_env_pkg;
  int     tb_errors;              // errors found by the checkers in tb_top
  longint watchdog_at = 400_000;  // cycle limit of the run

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
  `include "tba_tests_tables.sv"
  `include "tba_tests_cfr1.sv"
  typedef class tba_timing_tests;
  `include "tba_rand_cfg.sv"
  `include "tba_stim.sv"
  `include "tba_tests_rand.sv"
  `include "tba_tests_relock.sv"
  `include "tba_tests_ringstop.sv"
  `include "tba_tests_frame.sv"
  `include "tba_tests_stress.sv"
  `include "tba_tests_flush.sv"
  `include "tba_tests_regmap.sv"
  `include "tba_tests.sv"
  `include "tba_tests_timing.sv"
endpackage
