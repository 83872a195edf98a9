// =============================================================================
// sgof_fill_if.sv : cache line fill port
// =============================================================================

interface sgof_fill_if
  import sgof_pkg::*;
();

  logic                req_valid;
  logic                req_ready;
  logic [AddrW-1:0]    req_addr;   // 16-byte aligned
  logic [2:0]          req_beats;  // 1 to 4

  logic                rsp_valid;
  logic                rsp_ready;
  logic [AxiDataW-1:0] rsp_data;
  logic                rsp_last;

  modport cache(output req_valid, output req_addr, output req_beats, input req_ready,
                input rsp_valid, input rsp_data, input rsp_last, output rsp_ready);
  modport dma(input req_valid, input req_addr, input req_beats, output req_ready,
              output rsp_valid, output rsp_data, output rsp_last, input rsp_ready);
  modport mon(input req_valid, input req_addr, input req_beats, input req_ready,
              input rsp_valid, input rsp_data, input rsp_last, input rsp_ready);

endinterface
