// =============================================================================
// sgof_sgm_sum_if.sv : 16 aggregated sums of one slot
// =============================================================================

interface sgof_sgm_sum_if
  import sgof_sgm_pkg::*;
();

  logic          valid;
  sgm_sum_word_t word;

  modport src(output valid, output word);
  modport dst(input valid, input word);
  modport mon(input valid, input word);

endinterface
