// =============================================================================
// sgof_gate_sp_model.sv : behavioral single-port macro core
// =============================================================================

// As the platform model: the old word on a write, X on an idle cycle. Inputs
// are sampled on the falling edge, because the zero-delay netlist can change
// them in the time step of the rising edge before this model runs.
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

  logic [Width-1:0] mem    [Depth];
  logic             ce_q;
  logic             we_q;
  logic [AddrW-1:0] addr_q;
  logic [Width-1:0] wd_q;

  always_ff @(negedge clk) begin
    ce_q   <= ce_in;
    we_q   <= we_in;
    addr_q <= addr_in;
    wd_q   <= wd_in;
  end

  always_ff @(posedge clk) begin
    if (ce_q) begin
      if (we_q) begin
        mem[addr_q] <= wd_q;
      end
      rd_out <= mem[addr_q];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
