// =============================================================================
// sgof_sgm_ctl_if.sv : job start, configuration and flush of the datapath
// =============================================================================

interface sgof_sgm_ctl_if
  import sgof_sgm_pkg::*;
();

  logic     start;  // one pulse, cfg is valid from this cycle to the end of the job
  logic     flush;  // one pulse, every valid slot and row counter is cleared
  sgm_cfg_t cfg;

  modport seq(output start, output flush, output cfg);
  modport unit(input start, input flush, input cfg);

endinterface
