// =============================================================================
// sgof_sgm_seq_power_chk.sv : sequencer operand hold assertions
// =============================================================================

module sgof_sgm_seq_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned CheckSteps = 5,
    parameter int unsigned RulesW     = 13,
    parameter int unsigned PartsW     = 168,
    parameter int unsigned ProductW   = 132,
    parameter int unsigned EndW       = 102
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       idle_state,
    input logic                       job_start,
    input logic                       take_q,
    input logic      [CheckSteps-1:0] step_q,
    input sgm_desc_t                  desc_q,
    input logic      [    RulesW-1:0] rule_q,
    input logic      [    PartsW-1:0] parts_q,
    input logic      [  ProductW-1:0] product_q,
    input logic      [      EndW-1:0] end_q,
    input logic      [          31:0] cycles_q
);

  a_desc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take_q |=> $stable(desc_q))
  else $error("descriptor copy loaded without a job start");

  a_multiply_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_q[1] |=> $stable(rule_q) && $stable(parts_q))
  else $error("slice products loaded outside their check step");

  a_product_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_q[2] |=> $stable(product_q))
  else $error("products loaded outside their check step");

  a_end_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_q[3] |=> $stable(end_q))
  else $error("buffer ends loaded outside their check step");

  a_idle_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_state |-> (step_q == '0))
  else $error("check steps run while the sequencer is idle");

  a_idle_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_state && !job_start |=> $stable(cycles_q))
  else $error("cycle counter runs while the sequencer is idle");

endmodule

bind sgof_sgm_seq sgof_sgm_seq_power_chk #(
    .CheckSteps(CheckSteps),
    .RulesW    (NumRules),
    .PartsW    ($bits({part_low_q, part_high_q})),
    .ProductW  ($bits({product_q, odd_base_q})),
    .EndW      ($bits({end_q, beyond_q}))
) u_sgof_sgm_seq_power_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .idle_state(state_q == SeqIdle),
    .job_start (job.start),
    .take_q    (take_q),
    .step_q    (step_q),
    .desc_q    (desc_q),
    .rule_q    (rule_q),
    .parts_q   ({part_low_q, part_high_q}),
    .product_q ({product_q, odd_base_q}),
    .end_q     ({end_q, beyond_q}),
    .cycles_q  (cycles_q)
);
