# =============================================================================
# post_route_hold.tcl : hold repair on extracted parasitics after routing
# =============================================================================

# The hold repairs of CTS and global routing work on parasitic estimates, and
# on nets into RAM macro pins the extraction after detailed routing has taken
# up to 15.7 ps more than that. The routed design is therefore extracted, and
# paths under the margin get hold buffers on the extracted slack.

set sgof_margin $::env(SGOF_POST_ROUTE_HOLD_MARGIN)

proc sgof_extract {} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/5_2_route_eco.spef
  write_spef $spef
  read_spef $spef
}

proc sgof_worst_hold {} {
  set worst 1e9
  foreach corner $::env(CORNERS) {
    set slack [sta::worst_slack -corner $corner -min]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# Extracted hold slack
sgof_extract
set worst [sgof_worst_hold]
puts [format "sgof_eco hold before %.2f margin %.2f" $worst $sgof_margin]

# The detailed router of this session routes the new and moved nets again
# and keeps the rest of its routing
if {$worst < $sgof_margin} {
  global_route -start_incremental
  repair_timing -hold -hold_margin $sgof_margin -skip_pin_swap -skip_gate_cloning \
    -max_buffer_percent 20 -verbose
  detailed_placement
  check_placement -verbose
  global_route -end_incremental
  detailed_route -output_drc $::env(REPORTS_DIR)/5_route_eco_drc.rpt -verbose 1

  sgof_extract
  puts [format "sgof_eco hold after %.2f" [sgof_worst_hold]]
}
