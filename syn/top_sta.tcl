# =============================================================================
# top_sta.tcl : timing of the assembled design from the unit layouts
# =============================================================================

proc need_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq {}} {
    error "top_sta: $name is not set"
  }
  return $::env($name)
}

set results    [need_env SGOF_RESULTS]
set variant    [need_env SGOF_VARIANT]
set build      [need_env SGOF_BUILD_NAME]
set stage      [need_env SGOF_STAGE]
set top_dir    [need_env SGOF_TOP_DIR]
set sdc        [need_env SGOF_SDC]
set platform   [need_env SGOF_PLATFORM]
set wire_um    [need_env SGOF_WIRE_UM]
set path_count [need_env SGOF_PATH_COUNT]
set corners    {WC BC}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
define_corners {*}$corners
foreach corner $corners {
  foreach lib [need_env SGOF_${corner}_LIBS] {
    read_liberty -corner $corner $lib
  }
}

# -----------------------------------------------------------------------------
# Unit netlists and the top
# -----------------------------------------------------------------------------
# A mixed run takes the routed netlist of every unit that has one and the
# synthesized netlist of the rest, so that the paths between routed units can
# be timed before every unit is laid out
if {[lsearch -exact {final synth mixed} $stage] < 0} {
  error "top_sta: stage $stage is neither final, synth nor mixed"
}

set instances {}
set file [open $top_dir/instances.txt]
foreach line [split [read $file] \n] {
  if {[llength $line] == 2} {
    lappend instances {*}$line
  } elseif {[string trim $line] ne {}} {
    error "top_sta: instances.txt line not parsed: $line"
  }
}
close $file
if {[llength $instances] == 0} {
  error "top_sta: no unit instances in $top_dir/instances.txt"
}

# The top links every instance by module name, so a module name must belong
# to one unit netlist only
set units [lsort -unique [dict values $instances]]
array set defined_by {}
array set routed {}
foreach unit $units {
  set folder $results/results/asap7/sgof_${unit}_$build/$variant
  set routed($unit) [expr {$stage eq "final" || ($stage eq "mixed" && [file exists $folder/6_final.v])}]
  set netlist $folder/[expr {$routed($unit) ? "6_final.v" : "1_2_yosys.v"}]
  if {![file exists $netlist]} {
    error "top_sta: no layout netlist of unit $unit ($netlist)"
  }
  set file [open $netlist]
  foreach line [split [read $file] \n] {
    if {[regexp {^\s*module\s+(\S+?)\s*\(} $line -> module]} {
      if {[info exists defined_by($module)]} {
        error "top_sta: module $module is defined by units $defined_by($module) and $unit"
      }
      set defined_by($module) $unit
    }
  }
  close $file
  read_verilog $netlist
  puts "sgof_top netlist $unit $netlist routed $routed($unit)"
}
read_verilog $top_dir/sgof_top.v
link_design sgof_top

# Extracted parasitics of each unit instance. The synthesized netlists have
# none, so their nets inside the units are ideal.
foreach {instance unit} $instances {
  if {$routed($unit)} {
    set spef $results/results/asap7/sgof_${unit}_$build/$variant/6_final.spef
    if {![file exists $spef]} {
      error "top_sta: no parasitics of unit $unit ($spef)"
    }
    read_spef -path $instance $spef
    puts "sgof_top parasitics $instance $spef"
  } else {
    puts "sgof_top parasitics $instance none"
  }
}

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------
read_sdc $sdc
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Wires between units
# -----------------------------------------------------------------------------
# Each net from a unit output is a star of unbuffered wires of wire_um, one
# branch to every other unit or chip output it reaches, with the platform's
# signal wire RC. A branch loads the driver with its capacitance and delays
# its loads by its Elmore delay. Hold is checked with no wire, as between
# abutting units.
set wire_r {}
set wire_c {}
set file [open $platform/setRC.tcl]
foreach line [split [read $file] \n] {
  regexp {^\s*set_wire_rc\s+-signal\s+-resistance\s+(\S+)\s+-capacitance\s+(\S+)} $line -> wire_r wire_c
}
close $file
if {$wire_r eq {} || $wire_c eq {}} {
  error "top_sta: no signal wire RC in $platform/setRC.tcl"
}
set branch_c [expr {$wire_c * $wire_um}]
set branch_delay [expr {$wire_r * $wire_um * $branch_c / 2.0}]
puts [format "sgof_top wire %.0f um %.4f kohm/um %.4f fF/um branch %.2f fF %.2f ps" \
  $wire_um $wire_r $wire_c $branch_c $branch_delay]

# Owner of a cell pin: its unit instance, or top for a cell of sgof_top
proc owner {pin} {
  set name [lindex [split [get_full_name $pin] /] 0]
  if {[dict exists $::instances $name]} {
    return $name
  }
  return top
}

set boundary {}
set wires 0
set load_pins 0
foreach net [get_nets *] {
  set drivers [sta::net_driver_pins $net]
  if {[llength $drivers] > 1} {
    error "top_sta: net [get_full_name $net] has [llength $drivers] drivers"
  }
  set driver [lindex $drivers 0]
  if {$driver eq {} || [$driver is_top_level_port]} {
    continue
  }
  set home [owner $driver]
  set branches {}
  set far_loads {}
  foreach load [sta::net_load_pins $net] {
    if {[$load is_top_level_port]} {
      lappend branches [get_full_name $load]
    } elseif {[owner $load] ne $home} {
      lappend branches [owner $load]
      lappend far_loads $load
    }
  }
  set branches [lsort -unique $branches]
  if {[llength $branches] == 0} {
    continue
  }
  # A load set on the driver's own net overrides its extracted parasitics,
  # which drops the short wire from the driver to the unit port
  set driver_net [get_nets -of_objects $driver]
  set_load -max [expr {$branch_c * [llength $branches]}] $driver_net
  set_load -min 0.0 $driver_net
  foreach load $far_loads {
    foreach corner $corners {
      set_assigned_delay -net -scene $corner -max -from $driver -to $load $branch_delay
      set_assigned_delay -net -scene $corner -min -from $driver -to $load 0.0
    }
    incr load_pins
  }
  if {$far_loads ne {}} {
    lappend boundary {*}$far_loads
  }
  incr wires
}
puts "sgof_top wires $wires load_pins $load_pins"
if {[llength $boundary] == 0} {
  error "top_sta: no net between two units"
}

# -----------------------------------------------------------------------------
# Slack
# -----------------------------------------------------------------------------
proc pin_owner {pin} {
  if {[$pin is_top_level_port]} {
    return chip
  }
  return [owner $pin]
}

proc path_line {kind corner check path} {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts [format "sgof_top path %s %s %s %.2f %s %s %s %s" $kind $corner $check [get_property $path slack] \
    [pin_owner $start] [pin_owner $end] [get_full_name $start] [get_full_name $end]]
}

# Worst path of each pair of start and end owners that crosses a unit edge
foreach corner $corners {
  set scene [sta::find_scene $corner]
  foreach check {max min} {
    # Path objects last only until the next search, so TNS comes first
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $check]]
    set paths [find_timing_paths -scenes $corner -path_delay $check -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "top_sta: no $check path at $corner"
    }
    set worst [get_property [lindex $paths 0] slack]
    puts [format "sgof_top slack %s %s worst %.2f tns %.2f" $corner $check $worst $total]
    path_line all $corner $check [lindex $paths 0]

    set paths [find_timing_paths -scenes $corner -path_delay $check -through $boundary \
                 -group_path_count 20000 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "top_sta: no $check path between units at $corner"
    }
    set pairs {}
    foreach path $paths {
      set pair "[pin_owner [get_property $path startpoint]] [pin_owner [get_property $path endpoint]]"
      if {[dict exists $pairs $pair]} {
        continue
      }
      dict set pairs $pair 1
      path_line between $corner $check $path
      if {[dict size $pairs] == $path_count} {
        break
      }
    }
  }
}

# Worst path of each check and corner, and the worst path between units
foreach corner $corners {
  foreach check {max min} {
    report_checks -scenes $corner -path_delay $check -format full_clock_expanded -fields {capacitance slew fanout} -digits 2
    report_checks -scenes $corner -path_delay $check -through $boundary -format full_clock_expanded \
      -fields {capacitance slew fanout} -digits 2
  }
}
puts "sgof_top done"
