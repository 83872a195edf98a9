// =============================================================================
// sgof_dma_ctl_if.sv : DMA stop, drain and error report
// =============================================================================

interface sgof_dma_ctl_if
  import sgof_pkg::*;
();

  logic             stop;      // level: issue no new burst
  logic             idle;      // no burst outstanding, no command active
  logic             err_valid; // one pulse per error seen
  dma_err_e         err_kind;
  logic [AddrW-1:0] err_addr;

  modport ctl(output stop, input idle, input err_valid, input err_kind, input err_addr);
  modport dma(input stop, output idle, output err_valid, output err_kind, output err_addr);

endinterface
