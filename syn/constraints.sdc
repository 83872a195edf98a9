# =============================================================================
# constraints.sdc : one clock at 480 MHz, port delays
# =============================================================================

set clock_period 2083
set input_max    600
set input_min    50
set output_max   600
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
