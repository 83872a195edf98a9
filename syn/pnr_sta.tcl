# =============================================================================
# pnr_sta.tcl : routed nets and per-corner slack of a finished layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
# Timed against the constraints of the repository, not the copy in the run
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/sgof_signoff.sdc
load_design 6_final.odb sgof_signoff.sdc
set_propagated_clock [all_clocks]

# Extracted parasitics when the flow wrote them, else global-route estimates
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts "sgof_pnr parasitics spef"
} else {
  estimate_parasitics -global_routing
  puts "sgof_pnr parasitics global_route"
}

# Signal nets with two or more pins and no routed wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts "sgof_pnr nets $nets unrouted $unrouted"

# Power grid connectivity and area
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} message]} {
    puts "sgof_pnr power $net fail"
  } else {
    puts "sgof_pnr power $net pass"
  }
}
report_design_area

# Worst slack and total negative slack per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach check {max min} {
    set worst [sta::worst_slack -corner $corner -$check]
    set total [sta::total_negative_slack_scene_cmd $scene $check]
    puts [format "sgof_pnr slack %s %s worst %.2f tns %.2f" $corner $check \
      $worst [sta::time_sta_ui $total]]
  }
}

# Worst path of each check at each corner, for the log
foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -corner $corner -format full_clock_expanded -digits 2
}


# Port paths at the slow corner, for the budget between units. Chip ports
# keep the chip budget, so only ports that face another unit are listed.
proc port_path {kind args} {
  set paths [find_timing_paths -path_delay max -corner WC -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    puts "sgof_pnr port $kind none"
  } else {
    set path [lindex $paths 0]
    puts [format "sgof_pnr port %s %.2f %s %s" $kind [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

set chip_ports [get_ports -quiet {rst_ni psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
                                  prdata_o pready_o pslverr_o irq_o m_axi_*}]
set unit_inputs [delete_from_list [all_inputs] [concat [get_ports clk_i] $chip_ports]]
set unit_outputs [delete_from_list [all_outputs] $chip_ports]
if {[llength $unit_inputs] == 0 || [llength $unit_outputs] == 0} {
  error "sgof_pnr: no ports that face another unit"
}
set data_pins [all_registers -data_pins]
set clock_pins [all_registers -clock_pins]
set macros [get_cells -quiet -filter "ref_name =~ fake*"]
if {[llength $macros] > 0} {
  set data_pins [concat $data_pins [get_pins -of_objects $macros -filter "direction == input"]]
  set clock_pins [concat $clock_pins [get_pins -of_objects $macros -filter "name == clk"]]
}
port_path from_unit -from $unit_inputs -to $data_pins
port_path to_unit -from $clock_pins -to $unit_outputs
port_path through -from $unit_inputs -to $unit_outputs
