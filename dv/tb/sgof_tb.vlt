// =============================================================================
// sgof_tb.vlt : Verilator waivers of the top-level testbench
// =============================================================================

`verilator_config

// Testbench tasks are built as functions of their own to shorten the C++
// compile of the main process. IMPURE flags every one of them, because they
// reach the engine's ports and the testbench state. Test logs are the same
// with the tasks inlined and apart.
lint_off -rule IMPURE -file "*dv/tb/*.sv"
