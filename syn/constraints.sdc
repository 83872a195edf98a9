# =============================================================================
# constraints.sdc : one clock at 480 MHz, port delays
# =============================================================================

set clock_period  2083
set clock_latency 250
set input_max     600
set input_min     50
set output_max    600
set output_min    50

create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against a virtual clock that reaches the registers beyond
# the port 250 ps after the clock root, about the insertion delay CTS builds
# in a unit. An ideal edge at the port against the propagated tree inside
# would show a hold violation of the whole insertion delay on every input.
# Before CTS the tree inside is given the same latency.
create_clock -name clk_port -period $clock_period
set_clock_latency -source $clock_latency [get_clocks clk_port]
set_clock_latency $clock_latency [get_clocks clk]
set_clock_uncertainty 50 [get_clocks {clk clk_port}]

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk_port $data_inputs
set_input_delay -min $input_min -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]
