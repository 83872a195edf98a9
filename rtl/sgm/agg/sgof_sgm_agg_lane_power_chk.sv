// =============================================================================
// sgof_sgm_agg_lane_power_chk.sv : path recurrence operand hold assertions
// =============================================================================

module sgof_sgm_agg_lane_power_chk
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter int unsigned Quads = 4
) (
    input logic                             clk_i,
    input logic      [ Stages:1]            valid,
    input term_vec_t                        term_q,
    input logic                             outside_q,
    input path_vec_t                        path_q,
    input logic      [Quads-1:0][TermW-1:0] quad_q,
    input logic      [PathW-1:0]            limit_word_q,
    input logic      [TermW-1:0]            term_min_q,
    input logic      [PathW-1:0]            limit_min_q,
    input logic      [PathW-1:0]            minimum_q
);

  a_term_hold :
  assert property (@(posedge clk_i) !valid[StageTerm] |=> $stable(term_q) && $stable(outside_q))
  else $error("three-way minimum loaded without a valid slot");

  a_path_hold :
  assert property (@(posedge clk_i) !valid[StagePath] |=> $stable(
      path_q
  ) && $stable(
      quad_q
  ) && $stable(
      limit_word_q
  ))
  else $error("path terms or first tree level loaded without a valid slot");

  a_tree_hold :
  assert property (@(posedge clk_i) !valid[StageWord] |=> $stable(term_min_q) && $stable(limit_min_q))
  else $error("second tree level loaded without a valid slot");

  a_minimum_hold :
  assert property (@(posedge clk_i) !valid[StageMin] |=> $stable(minimum_q))
  else $error("pixel minimum loaded without a valid slot");

endmodule

bind sgof_sgm_agg_lane sgof_sgm_agg_lane_power_chk #(
    .Quads(Quads)
) u_sgof_sgm_agg_lane_power_chk (
    .clk_i       (clk_i),
    .valid       (valid_i),
    .term_q      (term_q),
    .outside_q   (outside_q),
    .path_q      (path_o),
    .quad_q      (quad_q),
    .limit_word_q(limit_word_q),
    .term_min_q  (term_min_q),
    .limit_min_q (limit_min_q),
    .minimum_q   (minimum_o)
);
