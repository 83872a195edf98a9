// =============================================================================
// sgof_dma_arb_chk.sv : round-robin order of the request arbiter
// =============================================================================

module sgof_dma_arb_chk #(
    parameter int unsigned Count = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Count-1:0] req_i,
    input logic             take_i,
    input logic [Count-1:0] grant_o
);

  // Last winner, one-hot; none after reset
  logic [Count-1:0] last_winner;
  logic [Count-1:0] expected;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_winner <= '0;
    end else if (take_i && (grant_o != '0)) begin
      last_winner <= grant_o;
    end
  end

  // Lowest request above the last winner, else the lowest request
  always_comb begin
    int unsigned start;
    expected = '0;
    start    = 0;
    for (int unsigned index = 0; index < Count; index++) begin
      if (last_winner[index]) start = index + 1;
    end
    for (int unsigned offset = 0; offset < Count; offset++) begin
      int unsigned index;
      index = (start + offset) % Count;
      if (expected == '0 && req_i[index]) begin
        expected = '0;
        expected[index] = 1'b1;
      end
    end
  end

  a_grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_round_robin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o == expected);

endmodule

bind sgof_dma_arb sgof_dma_arb_chk #(.Count(Count)) u_sgof_dma_arb_chk (.*);
