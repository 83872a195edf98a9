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

# Owner of a cell pin: its unit instance, or top for a cell of sgof_top
proc owner {pin} {
  set name [lindex [split [get_full_name $pin] /] 0]
  if {[dict exists $::instances $name]} {
    return $name
  }
  return top
}

# -----------------------------------------------------------------------------
# Chip clock tree
# -----------------------------------------------------------------------------
# A unit's port delays are measured from the clock at its reference flop, the
# first edge-triggered flop that the constraint file finds in the unit. The
# chip tree that joins the units is balanced to those flops, as a chip tree
# is balanced to the insertion delay of each block, so that every reference
# flop gets the clock at the same time. The run models it as a delay on the
# chip clock net into each unit: the latest reference arrival of all units
# less the unit's own, per corner. The slow corner gives the latest clock
# arrival (arrival_max) and the fast corner the earliest (arrival_min); skew
# between the corners of a real chip tree is left to the clock uncertainty.
set reference_of {}
foreach cell [all_registers -cells -edge_triggered] {
  if {![string match DFF* [get_property $cell ref_name]]} {
    continue
  }
  set instance [lindex [split [get_full_name $cell] /] 0]
  if {[dict exists $instances $instance] && ![dict exists $reference_of $instance]} {
    dict set reference_of $instance [get_pins [get_full_name $cell]/CLK]
  }
}
set clock_arrival {}
set clock_latest {WC 0.0 BC 0.0}
foreach {instance unit} $instances {
  if {![dict exists $reference_of $instance]} {
    error "top_sta: no reference flop in unit instance $instance"
  }
  set pin [dict get $reference_of $instance]
  # A layout names its reference flop in the constraints it writes
  if {$routed($unit)} {
    set file [open $results/results/asap7/sgof_${unit}_$build/$variant/6_final.sdc]
    set found [regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} [read $file] -> layout_reference]
    close $file
    if {!$found || "$instance/$layout_reference" ne [get_full_name $pin]} {
      error "top_sta: reference flop of $instance is [get_full_name $pin], its layout took [expr {$found ? $layout_reference : {none}}]"
    }
  }
  foreach {corner property} {WC arrival_max_rise BC arrival_min_rise} {
    set arrival [get_property $pin $property]
    if {![string is double -strict $arrival]} {
      error "top_sta: no clock arrival at [get_full_name $pin] ($arrival)"
    }
    dict set clock_arrival $instance $corner $arrival
    if {$arrival > [dict get $clock_latest $corner]} {
      dict set clock_latest $corner $arrival
    }
  }
}
# Each unit gets its own clock net from a buffer on the chip clock, whose
# delay is assigned per corner and whose output slew is held at zero, so that
# the unit's tree sees the clock as it did from the port
set clock_net [get_nets -quiet [get_full_name [get_ports clk_i]]]
set clock_cell [lindex [get_lib_cells -quiet */BUFx2_ASAP7_75t_R] 0]
if {$clock_net eq {} || $clock_cell eq {}} {
  error "top_sta: no chip clock net or no clock buffer cell"
}
foreach {instance unit} $instances {
  set clock_pin [get_pins -quiet $instance/clk_i]
  if {$clock_pin eq {}} {
    error "top_sta: unit instance $instance has no clock port"
  }
  disconnect_pin $clock_net $clock_pin
  set net [make_net sgof_chip_clock_$instance]
  connect_pin $net $clock_pin
  set buffer sgof_chip_clock_buffer_$instance
  make_instance $buffer $clock_cell
  connect_pin $clock_net [get_pins $buffer/A]
  connect_pin $net [get_pins $buffer/Y]
  foreach corner $corners {
    set delay [expr {[dict get $clock_latest $corner] - [dict get $clock_arrival $instance $corner]}]
    foreach check {-max -min} {
      set_assigned_delay -cell -scene $corner $check -from [get_pins $buffer/A] -to [get_pins $buffer/Y] $delay
      set_assigned_transition -scene $corner $check 0.0 [get_pins $buffer/Y]
    }
  }
}

# Every reference flop must now get the clock at the latest arrival
foreach {instance unit} $instances {
  set pin [dict get $reference_of $instance]
  set balanced [list WC [get_property $pin arrival_max_rise] BC [get_property $pin arrival_min_rise]]
  foreach corner $corners {
    if {abs([dict get $balanced $corner] - [dict get $clock_latest $corner]) > 0.5} {
      error "top_sta: reference flop of $instance gets the clock at [dict get $balanced $corner] at $corner"
    }
  }
  puts [format "sgof_top clock %s reference %s WC %.2f BC %.2f chip_delay WC %.2f BC %.2f balanced WC %.2f BC %.2f" \
    $instance [get_full_name $pin] \
    [dict get $clock_arrival $instance WC] [dict get $clock_arrival $instance BC] \
    [expr {[dict get $clock_latest WC] - [dict get $clock_arrival $instance WC]}] \
    [expr {[dict get $clock_latest BC] - [dict get $clock_arrival $instance BC]}] \
    [dict get $balanced WC] [dict get $balanced BC]]
}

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

set boundary {}
set wires 0
set load_pins 0
foreach net [get_nets *] {
  set drivers [sta::net_driver_pins $net]
  if {[llength $drivers] > 1} {
    error "top_sta: net [get_full_name $net] has [llength $drivers] drivers"
  }
  set driver [lindex $drivers 0]
  if {$driver eq {} || [$driver is_top_level_port] || [string match sgof_chip_clock_* [get_full_name $net]]} {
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
