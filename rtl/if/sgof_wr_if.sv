// =============================================================================
// sgof_wr_if.sv : element stream into a write channel, with credit
// =============================================================================

// A producer in the non-stalling datapath admits a pixel only when it holds a
// credit, and gets one back on every credit_ret pulse. Producers that can stall
// may use ready instead. valid without ready is an overrun.
interface sgof_wr_if
  import sgof_pkg::*;
();

  logic             valid;
  logic [ElemW-1:0] data;
  logic             ready;
  logic             credit_ret;

  modport src(output valid, output data, input ready, input credit_ret);
  modport dst(input valid, input data, output ready, output credit_ret);
  modport mon(input valid, input data, input ready, input credit_ret);

endinterface
