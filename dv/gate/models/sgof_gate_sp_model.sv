// =============================================================================
// sgof_gate_sp_model.sv : behavioral single-port macro core
// =============================================================================

// As the platform model: the old word on a write, X on an idle cycle
module sgof_gate_sp_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = 8
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
