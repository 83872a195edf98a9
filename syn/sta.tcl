# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

set platform $::env(SGOF_PLATFORM)
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  if {![string match *FAKE* $lib]} {
    read_liberty $lib
  }
}
foreach macro [split $::env(SGOF_MACROS)] {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog $::env(SGOF_NETLIST)
link_design [expr {[info exists ::env(SGOF_TOP)] ? $::env(SGOF_TOP) : "sgof_top"}]
read_sdc $::env(SGOF_SDC)

puts [format "worst slack max %.1f" [sta::worst_slack -max]]
puts [format "tns max %.1f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1

# Worst path of every endpoint under the margin: startpoint, endpoint, slack.
# The pins of a path run from its endpoint back to the clock port, so a path
# launched by a flop starts at the pin after the clock port.
proc print_paths {name count slack_max} {
  puts "sgof_${name} begin"
  foreach path_end [find_timing_paths -path_delay max -group_path_count $count -endpoint_path_count 1 \
                      -slack_max $slack_max] {
    set pins [[$path_end path] pins]
    set start [expr {[llength $pins] - 1}]
    if {[get_full_name [lindex $pins $start]] eq "clk_i"} {
      incr start -1
    }
    puts [format "%s %s %.1f" [get_full_name [lindex $pins $start]] [get_full_name [lindex $pins 0]] \
      [sta::time_sta_ui [$path_end slack]]]
  }
  puts "sgof_${name} end"
}
print_paths paths 1000000 $::env(SGOF_MARGIN)
print_paths worst 10 1e30
