// =============================================================================
// sgof_iter_stage_flat.sv : one iteration stage with flat ports for layout
// =============================================================================

module sgof_iter_stage_flat
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [IterW-1:0] iteration_i,

    // Pass control
    input logic      pass_start_i,
    input logic      pass_flush_i,
    input pass_cfg_t pass_cfg_i,

    // Beats in and out
    input  logic  in_valid_i,
    input  beat_t in_beat_i,
    output logic  out_valid_o,
    output beat_t out_beat_o
);

  sgof_pass_if pass ();
  sgof_beat_if in ();
  sgof_beat_if out ();

  assign pass.start = pass_start_i;
  assign pass.flush = pass_flush_i;
  assign pass.cfg = pass_cfg_i;

  assign in.valid = in_valid_i;
  assign in.beat = in_beat_i;

  assign out_valid_o = out.valid;
  assign out_beat_o = out.beat;

  sgof_iter_stage #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .iteration_i(iteration_i),
      .pass       (pass),
      .in         (in),
      .out        (out)
  );

endmodule
