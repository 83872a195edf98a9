// =============================================================================
// sgof_recip_chk.sv : reciprocal latency and range assertions
// =============================================================================

module sgof_recip_chk
  import sgof_pkg::*;
#(
    parameter int unsigned Latency = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic                 valid_i,
    input logic [   DenomW-1:0] denom_i,
    input logic                 valid_o,
    input logic [RecipExpW-1:0] exp_o,
    input logic [RecipManW-1:0] man_o
);

  // Fixed latency
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) valid_i |-> ##Latency valid_o);

  a_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) !valid_i |-> ##Latency !valid_o);

  a_clear_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !valid_o);

  // Operand range
  a_denom_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> denom_i != '0);

  a_exp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> exp_o <= RecipExpW'(DenomW - 1));

endmodule

bind sgof_recip sgof_recip_chk #(.Latency(Latency)) u_sgof_recip_chk (.*);
