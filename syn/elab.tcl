# =============================================================================
# elab.tcl : Yosys elaboration checks of the whole design
# =============================================================================

yosys -import

set params [split $::env(SGOF_PARAMS)]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_top {*}$params {*}[exec syn/files.sh]
hierarchy -check -top sgof_top
proc

# Latches
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Loops, undriven and multiply driven nets
flatten
opt_clean
check -assert
