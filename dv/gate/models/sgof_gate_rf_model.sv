// =============================================================================
// sgof_gate_rf_model.sv : behavioral register-file macro core
// =============================================================================

// A read of the word written in the same cycle returns the old word.
module sgof_gate_rf_model #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = 7
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [Width-1:0] rdata_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
