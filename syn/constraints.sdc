# =============================================================================
# constraints.sdc : one clock at 480 MHz, port delays
# =============================================================================

set clock_period 2083
set input_max    600
set output_max   600

# Minimum delays are one hold contract between units laid out apart. The hold
# check at an output includes the clock uncertainty, so an output minimum of 0
# makes every output change no earlier than 50 ps after the edge, and that is
# what the input minimum of 50 assumes. A path between two units then keeps one
# 50 ps uncertainty for the skew between their clock trees, as a path inside a
# unit does.
set input_min    50
set output_min   0

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays are measured from the clock at a flop of the design rather than
# from the ideal edge. The chip tree reaches the flops beyond a port at about
# the same time as these, and an ideal edge against the propagated tree would
# show the whole insertion delay as a hold violation on every input.
set reference {}
foreach cell [all_registers -cells -edge_triggered] {
  if {[string match DFF* [get_property $cell ref_name]]} {
    set reference [get_pins [get_full_name $cell]/CLK]
    break
  }
}
if {$reference eq {}} {
  error "constraints.sdc: no flop to take the port clock from"
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]
