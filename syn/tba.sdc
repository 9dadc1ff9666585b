# 491.52 MHz, time in ps
create_clock -name clk -period 2034 [get_ports i_clk]

# The hold uncertainty covers variation of the clock tree, about 240 ps deep,
# at the fast corner. No derate is set, so this is the only margin for skew
# that the tree gains on silicon.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {i_clk i_rst_n i_fh_clk}]]

# Ports meet registers in the neighbouring blocks. Both limits are given so
# that hold is checked on every port as well as setup.
set_input_delay -max 600 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# The reset is distributed without buffering before placement, so only its
# data pins are timed here.
set_input_delay -max 600 -clock clk [get_ports i_rst_n]
set_input_delay -min 50 -clock clk [get_ports i_rst_n]

# FRONTHAUL STREAM CLOCK
# Only the fronthaul build and its stream crossing have i_fh_clk. The stream
# runs at up to 402.84 MHz, unrelated to i_clk. The crossing paths (gray
# pointers and reset levels through the synchronizer wrapper, and FIFO
# entries read from the two-clock flop array) are bounded by one i_clk
# period instead of being cut by clock groups, because an entry is read two
# i_clk edges after its pointer moves and a longer path would be read
# unsettled. Hold between the two clocks has no meaning and is not checked.
set fh_clock_ports [get_ports -quiet i_fh_clk]
if {[llength $fh_clock_ports] > 0} {
  create_clock -name fh_clk -period 2482 $fh_clock_ports
  set_clock_uncertainty -setup 50 [get_clocks fh_clk]
  set_clock_uncertainty -hold 50 [get_clocks fh_clk]

  set fh_inputs [get_ports -quiet {i_fh_rst_n i_fh_tvalid i_fh_tdata* i_fh_tkeep* i_fh_tlast i_fh_tuser i_tvalid i_tdata* i_tkeep* i_tlast i_tuser}]
  set_input_delay -max 600 -clock fh_clk $fh_inputs
  set_input_delay -min 50 -clock fh_clk $fh_inputs

  set_max_delay 2034 -ignore_clock_latency -from [get_clocks fh_clk] -to [get_clocks clk]
  set_max_delay 2034 -ignore_clock_latency -from [get_clocks clk] -to [get_clocks fh_clk]
  set_false_path -hold -from [get_clocks fh_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks fh_clk]
}
