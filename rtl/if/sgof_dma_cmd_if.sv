// =============================================================================
// sgof_dma_cmd_if.sv : 2-D channel command and completion
// =============================================================================

interface sgof_dma_cmd_if
  import sgof_pkg::*;
();

  logic     valid;
  logic     ready;
  dma_cmd_t cmd;
  logic     done;  // one pulse when the command has completed

  modport ctl(output valid, output cmd, input ready, input done);
  modport dma(input valid, input cmd, output ready, output done);
  modport mon(input valid, input cmd, input ready, input done);

endinterface
