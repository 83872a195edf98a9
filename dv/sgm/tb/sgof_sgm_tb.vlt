// =============================================================================
// sgof_sgm_tb.vlt : Verilator waivers of the stereo testbench
// =============================================================================

`verilator_config

// The APB manager's transfer task is kept apart from the caller and reaches
// the testbench clock, which Verilator flags as IMPURE
lint_off -rule IMPURE -file "*dv/tb/sgof_apb_bfm.sv"
