// =============================================================================
// sgof_sgm_job_if.sv : job hand-off between registers and sequencer
// =============================================================================

interface sgof_sgm_job_if
  import sgof_sgm_pkg::*;
();

  logic      start;  // regs: a job starts, the shadow holds it from the next cycle, one pulse
  sgm_desc_t desc;  // regs: shadow copy of the active job
  logic      abort_req;  // regs: abort accepted while the job is active, one pulse
  logic      cpl_valid;  // seq: completion record, one pulse
  sgm_cpl_t  cpl;

  modport regs(output start, output desc, output abort_req, input cpl_valid, input cpl);
  modport seq(input start, input desc, input abort_req, output cpl_valid, output cpl);

endinterface
