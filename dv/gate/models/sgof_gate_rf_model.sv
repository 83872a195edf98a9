// =============================================================================
// sgof_gate_rf_model.sv : behavioral register-file macro core
// =============================================================================

// A read of the word written in the same cycle returns the old word, and an
// idle cycle drives X. Inputs are sampled on the falling edge, because the
// zero-delay netlist can change them in the time step of the rising edge
// before this model runs.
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

  logic [Width-1:0] mem     [Depth];
  logic             wen_q;
  logic [AddrW-1:0] waddr_q;
  logic [Width-1:0] wdata_q;
  logic [Width-1:0] wmask_q;
  logic             ren_q;
  logic [AddrW-1:0] raddr_q;

  always_ff @(negedge wclk) begin
    wen_q   <= wen_in;
    waddr_q <= waddr_in;
    wdata_q <= wdata_in;
    wmask_q <= wmask_in;
  end

  always_ff @(negedge rclk) begin
    ren_q   <= ren_in;
    raddr_q <= raddr_in;
  end

  always_ff @(posedge wclk) begin
    if (wen_q) begin
      mem[waddr_q] <= (mem[waddr_q] & ~wmask_q) | (wdata_q & wmask_q);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_q) begin
      rdata_out <= mem[raddr_q];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
