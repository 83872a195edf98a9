// =============================================================================
// sgof_tb.vlt : Verilator waivers of the top-level testbench
// =============================================================================

`verilator_config

// Testbench tasks are built as functions of their own, which shortens the C++
// compile of the main process. They drive and sample the engine's ports, and
// the scheduler of version 5.052 orders these accesses with the calling process.
lint_off -rule IMPURE -file "*dv/tb/*.sv"
