// =============================================================================
// sgof_dma_arb.sv : round-robin request arbiter
// =============================================================================

module sgof_dma_arb #(
    parameter int unsigned Count = 3
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Count-1:0] req_i,
    input  logic             take_i,
    output logic [Count-1:0] grant_o
);

  logic [Count-1:0] prio_mask;
  logic [Count-1:0] masked;
  logic [Count-1:0] pool;

  // Lowest request above the last winner, else lowest request
  assign masked  = req_i & prio_mask;
  assign pool    = (masked != '0) ? masked : req_i;
  assign grant_o = pool & (~pool + Count'(1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prio_mask <= '1;
    end else if (take_i && (grant_o != '0)) begin
      prio_mask <= ~(grant_o | (grant_o - Count'(1)));
    end
  end

endmodule
