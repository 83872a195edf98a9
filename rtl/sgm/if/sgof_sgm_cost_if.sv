// =============================================================================
// sgof_sgm_cost_if.sv : 16 matching costs of one slot
// =============================================================================

interface sgof_sgm_cost_if
  import sgof_sgm_pkg::*;
();

  logic           valid;
  sgm_cost_word_t word;

  modport src(output valid, output word);
  modport dst(input valid, input word);
  modport mon(input valid, input word);

endinterface
