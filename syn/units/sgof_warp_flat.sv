// =============================================================================
// sgof_warp_flat.sv : warp unit with flat ports for layout
// =============================================================================

module sgof_warp_flat
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass control
    input logic      pass_start_i,
    input logic      pass_flush_i,
    input pass_cfg_t pass_cfg_i,

    // Coarse flow stream
    input  logic             coarse_valid_i,
    input  logic [ElemW-1:0] coarse_data_i,
    input  logic             coarse_eol_i,
    input  logic             coarse_eof_i,
    output logic             coarse_ready_o,

    // Line fills
    output logic                fill_req_valid_o,
    input  logic                fill_req_ready_i,
    output logic [   AddrW-1:0] fill_req_addr_o,
    output logic [         2:0] fill_req_beats_o,
    input  logic                fill_rsp_valid_i,
    output logic                fill_rsp_ready_o,
    input  logic [AxiDataW-1:0] fill_rsp_data_i,
    input  logic                fill_rsp_last_i,

    // Warped samples
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output warp_sample_t out_sample_o
);

  sgof_pass_if pass ();
  sgof_stream_if coarse ();
  sgof_fill_if fill ();
  sgof_warp_if out ();

  assign pass.start       = pass_start_i;
  assign pass.flush       = pass_flush_i;
  assign pass.cfg         = pass_cfg_i;

  assign coarse.valid     = coarse_valid_i;
  assign coarse.data      = coarse_data_i;
  assign coarse.eol       = coarse_eol_i;
  assign coarse.eof       = coarse_eof_i;
  assign coarse_ready_o   = coarse.ready;

  assign fill_req_valid_o = fill.req_valid;
  assign fill.req_ready   = fill_req_ready_i;
  assign fill_req_addr_o  = fill.req_addr;
  assign fill_req_beats_o = fill.req_beats;
  assign fill.rsp_valid   = fill_rsp_valid_i;
  assign fill_rsp_ready_o = fill.rsp_ready;
  assign fill.rsp_data    = fill_rsp_data_i;
  assign fill.rsp_last    = fill_rsp_last_i;

  assign out_valid_o      = out.valid;
  assign out.ready        = out_ready_i;
  assign out_sample_o     = out.sample;

  sgof_warp #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_warp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pass  (pass),
      .coarse(coarse),
      .fill  (fill),
      .out   (out)
  );

endmodule
