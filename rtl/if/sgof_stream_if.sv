// =============================================================================
// sgof_stream_if.sv : element stream with row and frame ends
// =============================================================================

interface sgof_stream_if
  import sgof_pkg::*;
();

  logic             valid;
  logic             ready;
  logic [ElemW-1:0] data;
  logic             eol;
  logic             eof;

  modport src(output valid, output data, output eol, output eof, input ready);
  modport dst(input valid, input data, input eol, input eof, output ready);
  modport mon(input valid, input data, input eol, input eof, input ready);

endinterface
