// =============================================================================
// sgof_beat_if.sv : non-stalling pass datapath beat
// =============================================================================

interface sgof_beat_if
  import sgof_pkg::*;
();

  logic  valid;
  beat_t beat;

  modport src(output valid, output beat);
  modport dst(input valid, input beat);

endinterface
