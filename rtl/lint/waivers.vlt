// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds constants for every unit and build, so any one build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*sgof_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*sgof_sgm_pkg.sv"

// Unused outputs of shared FIFOs and buffers are left open by name on purpose.
lint_off -rule PINCONNECTEMPTY

// Checkers take whole interfaces and structs and look at a few fields.
lint_off -rule UNUSEDSIGNAL -file "*_chk.sv"

// Checkers compare against values a fixed pipeline depth back.
lint_off -rule TICKCOUNT -file "*_chk.sv"

// Generic occupancy checks are constant for depths that fill their counter.
lint_off -rule CMPCONST -file "*_chk.sv"
