// =============================================================================
// sgof_sgm_select_min_power_chk.sv : minimum tree operand hold assertions
// =============================================================================

module sgof_sgm_select_min_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned QuarterW   = 4 * (3 * SumW + LaneW),
    parameter int unsigned CandidateW = 3 * SumW + LaneW
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  valid,
    input logic                  quarter_valid_q,
    input logic                  group_valid_q,
    input logic [      SumW-1:0] prev_top_q,
    input logic [  QuarterW-1:0] quarter_q,
    input logic [      SumW-1:0] quarter_lane0_q,
    input logic [CandidateW-1:0] group_q,
    input logic [      SumW-1:0] group_lane0_q,
    input logic [      SumW-1:0] best_value_q,
    input logic [      SumW-1:0] best_below_q,
    input logic [      SumW-1:0] best_above_q,
    input logic [  DispIdxW-1:0] best_disp_q
);

  a_leaf_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid |=> $stable(prev_top_q))
  else $error("lane 15 sum kept without a valid slot");

  a_quarter_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid |=> $stable(
      quarter_q
  ) && $stable(
      quarter_lane0_q
  ))
  else $error("first tree levels loaded without a valid slot");

  a_group_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !quarter_valid_q |=> $stable(
      group_q
  ) && $stable(
      group_lane0_q
  ))
  else $error("group minimum loaded without a valid slot");

  a_best_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !group_valid_q |=> $stable(
      best_value_q
  ) && $stable(
      best_below_q
  ) && $stable(
      best_above_q
  ) && $stable(
      best_disp_q
  ))
  else $error("running minimum loaded without a valid group");

endmodule

bind sgof_sgm_select_min sgof_sgm_select_min_power_chk u_sgof_sgm_select_min_power_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid          (valid_i),
    .quarter_valid_q(quarter_valid_q),
    .group_valid_q  (group_valid_q),
    .prev_top_q     (prev_top_q),
    .quarter_q      ({quarter_q[3], quarter_q[2], quarter_q[1], quarter_q[0]}),
    .quarter_lane0_q(quarter_lane0_q),
    .group_q        (group_q),
    .group_lane0_q  (group_lane0_q),
    .best_value_q   (best_value_q),
    .best_below_q   (best_below_q),
    .best_above_q   (best_above_q),
    .best_disp_q    (best_disp_q)
);
