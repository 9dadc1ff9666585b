`verilator_config

// Package constants and register offsets serve several units and the C header
lint_off -rule UNUSEDPARAM -file "*rtl/tba_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tba_rx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tba_fh_pkg.sv"

// The stream helpers take a whole stream number and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/tba_rx_pkg.sv" -match "*'s'*"

// Macro simulation models keep the macro's own port names
lint_off -rule DECLFILENAME -file "*rtl/models/*"

// The flop version of the delay line holds no control state, so it ignores the reset
lint_off -rule UNUSEDSIGNAL -file "*rtl/tba_delay_line.sv" -match "*'i_rst_n'*"

// The RAM wrapper's start flag exists only for its assertion in simulation and
// must be low before the first edge, which is what its initial value gives
lint_off -rule PROCASSINIT -file "*rtl/tba_ram_sp.sv" -match "*started_r*"
