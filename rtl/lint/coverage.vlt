`verilator_config

// Line and branch figures count the design only. The testbenches, the
// macro simulation models and the simulator's own standard package are
// built without line and branch points, which also keeps the instrumented
// top-level build short. Covergroups and cover properties of the testbenches
// are user coverage and still count.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/models/*"
coverage_off -file "*verilated_std.sv"
