// =============================================================================
// sgof_pass_if.sv : pass configuration broadcast
// =============================================================================

// cfg is stable from the start pulse until the next start. flush clears every
// valid bit, counter and queue of the pass datapath in one cycle.
interface sgof_pass_if
  import sgof_pkg::*;
();

  logic      start;
  logic      flush;
  pass_cfg_t cfg;

  modport seq(output start, output flush, output cfg);
  modport unit(input start, input flush, input cfg);

endinterface
