// =============================================================================
// sgof_sgm_cost_chk.sv : cost latency, spacing and range assertions
// =============================================================================

module sgof_sgm_cost_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned Latency = 5
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush,
    input logic           in_valid,
    input sgm_slot_t      in_slot,
    input logic           out_valid,
    input sgm_cost_word_t out_word
);

  // Flushes within the last Latency clocks
  logic [Latency-1:0] flush_q;
  logic               settled;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= '1;
    end else begin
      flush_q <= {flush_q[Latency-2:0], flush};
    end
  end

  assign settled = (flush_q == '0);

  // ---------------------------------------------------------------------------
  // Latency and spacing
  // ---------------------------------------------------------------------------
  a_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> (out_valid == $past(in_valid, Latency)))
  else $error("cost slot spacing differs from the census slot spacing");

  a_slot_delayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled && out_valid |-> (out_word.slot == $past(
      in_slot, Latency
  )))
  else $error("cost slot tag differs from the census slot tag");

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> !out_valid);

  // ---------------------------------------------------------------------------
  // Lane values
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    a_cost_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid |-> (out_word.cost[lane] <= CostW'(CostMax)));

    a_cost_outside :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid && (Lanes * 32'(out_word.slot.group) + lane > 32'(out_word.slot.x)) |->
        (out_word.cost[lane] == CostW'(CostMax)))
    else $error("lane %0d with x - d < 0 has cost %0d", lane, out_word.cost[lane]);
  end

endmodule

bind sgof_sgm_cost sgof_sgm_cost_chk #(
    .Latency(Latency)
) u_sgof_sgm_cost_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .flush    (ctl.flush),
    .in_valid (in.valid),
    .in_slot  (in.word.slot),
    .out_valid(out.valid),
    .out_word (out.word)
);
