# =============================================================================
# elab.tcl : Yosys elaboration checks of the whole design
# =============================================================================

set params [split $::env(SGOF_PARAMS)]
set dump $::env(SGOF_DUMP)
set top [expr {[info exists ::env(SGOF_TOP)] ? $::env(SGOF_TOP) : "sgof_top"}]
set list [expr {[info exists ::env(SGOF_LIST)] ? $::env(SGOF_LIST) : "rtl/sgof.f"}]
yosys read_slang -D SYNTHESIS --ignore-assertions --top $top {*}$params {*}[exec syn/files.sh $list]
yosys hierarchy -check -top $top
yosys proc

# Latches
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}

# Loops and multiply driven nets
yosys flatten
yosys opt_clean
yosys check -assert

# Undriven nets: the frontend ties them to x, so look for x constants
yosys write_rtlil $dump
set undriven {}
set handle [open $dump r]
while {[gets $handle line] >= 0} {
  if {[regexp {^  connect\s+(\S+)\s+\d+'[01]*x} $line -> net]} {
    lappend undriven $net
  }
}
close $handle
if {[llength $undriven] > 0} {
  puts "elab: undriven nets: [join [lrange $undriven 0 40] { }]"
  exit 1
}
