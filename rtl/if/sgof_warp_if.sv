// =============================================================================
// sgof_warp_if.sv : warped samples and initial flow, raster order
// =============================================================================

interface sgof_warp_if
  import sgof_pkg::*;
();

  logic         valid;
  logic         ready;
  warp_sample_t sample;

  modport src(output valid, output sample, input ready);
  modport dst(input valid, input sample, output ready);

endinterface
