// =============================================================================
// sgof_sgm_census_if.sv : census descriptors of one slot
// =============================================================================

interface sgof_sgm_census_if
  import sgof_sgm_pkg::*;
();

  logic             valid;
  sgm_census_word_t word;

  modport src(output valid, output word);
  modport dst(input valid, input word);
  modport mon(input valid, input word);

endinterface
