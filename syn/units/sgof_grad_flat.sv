// =============================================================================
// sgof_grad_flat.sv : gradient unit with flat ports for layout
// =============================================================================

module sgof_grad_flat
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

    // New frame stream
    input  logic             i1_valid_i,
    input  logic [ElemW-1:0] i1_data_i,
    input  logic             i1_eol_i,
    input  logic             i1_eof_i,
    output logic             i1_ready_o,

    // Warped samples
    input  logic         warp_valid_i,
    output logic         warp_ready_o,
    input  warp_sample_t warp_sample_i,

    // Record stream out
    output logic             rec_valid_o,
    output logic [ElemW-1:0] rec_data_o,
    input  logic             rec_ready_i,
    input  logic             rec_credit_ret_i,

    // Beats to the iteration pipeline
    output logic  out_valid_o,
    output beat_t out_beat_o,

    input  logic flow_credit_ok_i,
    input  logic rec_credit_ok_i,
    output logic flow_credit_take_o,
    output logic rec_credit_take_o
);

  sgof_pass_if pass ();
  sgof_stream_if i1 ();
  sgof_warp_if warp ();
  sgof_wr_if rec ();
  sgof_beat_if out ();

  assign pass.start     = pass_start_i;
  assign pass.flush     = pass_flush_i;
  assign pass.cfg       = pass_cfg_i;

  assign i1.valid       = i1_valid_i;
  assign i1.data        = i1_data_i;
  assign i1.eol         = i1_eol_i;
  assign i1.eof         = i1_eof_i;
  assign i1_ready_o     = i1.ready;

  assign warp.valid     = warp_valid_i;
  assign warp_ready_o   = warp.ready;
  assign warp.sample    = warp_sample_i;

  assign rec_valid_o    = rec.valid;
  assign rec_data_o     = rec.data;
  assign rec.ready      = rec_ready_i;
  assign rec.credit_ret = rec_credit_ret_i;

  assign out_valid_o    = out.valid;
  assign out_beat_o     = out.beat;

  sgof_grad #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES)
  ) u_grad (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pass              (pass),
      .i1                (i1),
      .warp              (warp),
      .rec               (rec),
      .out               (out),
      .flow_credit_ok_i  (flow_credit_ok_i),
      .rec_credit_ok_i   (rec_credit_ok_i),
      .flow_credit_take_o(flow_credit_take_o),
      .rec_credit_take_o (rec_credit_take_o)
  );

endmodule
