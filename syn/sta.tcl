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
link_design sgof_top
read_sdc $::env(SGOF_SDC)

report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1
