// =============================================================================
// sgof_job_if.sv : job hand-off between registers and sequencer
// =============================================================================

interface sgof_job_if
  import sgof_pkg::*;
();

  logic  avail;      // regs: a job may start (queue, hold, completion room)
  logic  take;       // seq: pop the head into the shadow this cycle
  desc_t desc;       // regs: shadow copy of the active job
  logic  abort_req;  // regs: abort accepted while busy, one pulse
  logic  busy;       // seq: a job is active
  logic  fail;       // seq: failure latched this cycle (invalid, bus, window)
  logic  cpl_valid;  // seq: completion record, one pulse
  cpl_t  cpl;

  modport regs(output avail, output desc, output abort_req, input take, input busy, input fail,
               input cpl_valid, input cpl);
  modport seq(input avail, input desc, input abort_req, output take, output busy, output fail,
              output cpl_valid, output cpl);

endinterface
