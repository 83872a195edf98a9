// =============================================================================
// sgof_pyr_flat.sv : pyramid builder with flat ports for layout
// =============================================================================

module sgof_pyr_flat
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

    // Level 0 stream
    input  logic             src_valid_i,
    input  logic [ElemW-1:0] src_data_i,
    input  logic             src_eol_i,
    input  logic             src_eof_i,
    output logic             src_ready_o,

    // Level write streams
    output logic             lvl1_valid_o,
    output logic [ElemW-1:0] lvl1_data_o,
    input  logic             lvl1_ready_i,
    input  logic             lvl1_credit_ret_i,
    output logic             lvl2_valid_o,
    output logic [ElemW-1:0] lvl2_data_o,
    input  logic             lvl2_ready_i,
    input  logic             lvl2_credit_ret_i,
    output logic             lvl3_valid_o,
    output logic [ElemW-1:0] lvl3_data_o,
    input  logic             lvl3_ready_i,
    input  logic             lvl3_credit_ret_i
);

  sgof_pass_if pass ();
  sgof_stream_if src ();
  sgof_wr_if lvl1 ();
  sgof_wr_if lvl2 ();
  sgof_wr_if lvl3 ();

  assign pass.start      = pass_start_i;
  assign pass.flush      = pass_flush_i;
  assign pass.cfg        = pass_cfg_i;

  assign src.valid       = src_valid_i;
  assign src.data        = src_data_i;
  assign src.eol         = src_eol_i;
  assign src.eof         = src_eof_i;
  assign src_ready_o     = src.ready;

  assign lvl1_valid_o    = lvl1.valid;
  assign lvl1_data_o     = lvl1.data;
  assign lvl1.ready      = lvl1_ready_i;
  assign lvl1.credit_ret = lvl1_credit_ret_i;
  assign lvl2_valid_o    = lvl2.valid;
  assign lvl2_data_o     = lvl2.data;
  assign lvl2.ready      = lvl2_ready_i;
  assign lvl2.credit_ret = lvl2_credit_ret_i;
  assign lvl3_valid_o    = lvl3.valid;
  assign lvl3_data_o     = lvl3.data;
  assign lvl3.ready      = lvl3_ready_i;
  assign lvl3.credit_ret = lvl3_credit_ret_i;

  sgof_pyr #(
      .MAX_WIDTH (MAX_WIDTH),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_pyr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pass  (pass),
      .src   (src),
      .lvl1  (lvl1),
      .lvl2  (lvl2),
      .lvl3  (lvl3)
  );

endmodule
