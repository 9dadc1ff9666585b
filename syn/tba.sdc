# 491.52 MHz, time in ps
create_clock -name clk -period 2034 [get_ports i_clk]

# Jitter moves the capturing edge of the next cycle, so it counts against
# setup. Hold compares launch and capture on the same edge, where only a
# small margin for extraction and crosstalk is kept; 50 ps there asked for a
# hold buffer on almost every short register-to-register path.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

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
