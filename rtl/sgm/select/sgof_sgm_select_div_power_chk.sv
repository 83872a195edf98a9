// =============================================================================
// sgof_sgm_select_div_power_chk.sv : divider operand hold assertions
// =============================================================================

module sgof_sgm_select_div_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned QuotW  = 5,
    parameter int unsigned PixelW = 18,
    parameter int unsigned DenW   = 11,
    parameter int unsigned RemW   = 12
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          valid,
    input logic                          diff_valid_q,
    input logic [PixelW-1:0]             diff_pixel_q,
    input logic                          edge_q,
    input logic [  SumW-1:0]             rise_below_q,
    input logic [  SumW-1:0]             rise_above_q,
    input logic [PixelW-1:0]             start_pixel_q,
    input logic                          negative_q,
    input logic [  DenW-1:0]             den_q,
    input logic [  RemW-1:0]             num_abs_q,
    input logic [ QuotW-1:0]             step_in_valid,
    input logic [ QuotW-1:0][PixelW-1:0] step_pixel_q,
    input logic [ QuotW-1:0]             step_neg_q,
    input logic [ QuotW-1:0][  DenW-1:0] step_den_q,
    input logic [ QuotW-1:0][  RemW-1:0] step_rem_q,
    input logic [ QuotW-1:0][ QuotW-1:0] step_quot_q
);

  a_rise_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid |=> $stable(
      diff_pixel_q
  ) && $stable(
      edge_q
  ) && $stable(
      rise_below_q
  ) && $stable(
      rise_above_q
  ))
  else $error("parabola rises loaded without a pixel result");

  a_start_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !diff_valid_q |=> $stable(
      start_pixel_q
  ) && $stable(
      negative_q
  ) && $stable(
      den_q
  ) && $stable(
      num_abs_q
  ))
  else $error("divider operands loaded without a pixel result");

  for (genvar step = 0; step < QuotW; step++) begin : g_step
    a_step_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !step_in_valid[step] |=> $stable(
        step_pixel_q[step]
    ) && $stable(
        step_neg_q[step]
    ) && $stable(
        step_den_q[step]
    ) && $stable(
        step_rem_q[step]
    ) && $stable(
        step_quot_q[step]
    ))
    else $error("divider step %0d loaded without a pixel result", step);
  end

endmodule

bind sgof_sgm_select_div sgof_sgm_select_div_power_chk #(
    .QuotW (QuotW),
    .PixelW($bits(pixel_t)),
    .DenW  (DenW),
    .RemW  (RemW)
) u_sgof_sgm_select_div_power_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid(valid_i),
    .diff_valid_q(diff_valid_q),
    .diff_pixel_q(diff_pixel_q),
    .edge_q(edge_q),
    .rise_below_q(rise_below_q),
    .rise_above_q(rise_above_q),
    .start_pixel_q(start_pixel_q),
    .negative_q(negative_q),
    .den_q(den_q),
    .num_abs_q(num_abs_q),
    .step_in_valid({
      g_step[4].in_valid, g_step[3].in_valid, g_step[2].in_valid, g_step[1].in_valid, g_step[0].in_valid
    }),
    .step_pixel_q({step_pixel_q[4], step_pixel_q[3], step_pixel_q[2], step_pixel_q[1], step_pixel_q[0]}),
    .step_neg_q({step_neg_q[4], step_neg_q[3], step_neg_q[2], step_neg_q[1], step_neg_q[0]}),
    .step_den_q({step_den_q[4], step_den_q[3], step_den_q[2], step_den_q[1], step_den_q[0]}),
    .step_rem_q({step_rem_q[4], step_rem_q[3], step_rem_q[2], step_rem_q[1], step_rem_q[0]}),
    .step_quot_q({step_quot_q[4], step_quot_q[3], step_quot_q[2], step_quot_q[1], step_quot_q[0]})
);
