// =============================================================================
// sgof_dma_err.sv : DMA error slots and report
// =============================================================================

// One slot a source, reported lowest index first. An error is reported in
// the cycle after it arrives unless a lower slot is pending. A bus error that
// finds its slot still pending is merged into it.
module sgof_dma_err
  import sgof_pkg::*;
#(
    parameter int unsigned NumWindow = NumRdCh + 1 + NumWrCh,
    parameter int unsigned NumErr    = NumWindow + NumRdCh + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Window slots first, then bus slots
    input logic [NumErr-1:0]            new_i,
    input logic [NumErr-1:0][AddrW-1:0] new_addr_i,

    output logic                 valid_o,
    output dma_err_e             kind_o,
    output logic     [AddrW-1:0] addr_o
);

  logic [NumErr-1:0]            pending;
  logic [NumErr-1:0][AddrW-1:0] slot_addr;
  logic [NumErr-1:0]            waiting;
  logic [NumErr-1:0]            pick;

  assign waiting = pending | new_i;
  assign pick    = waiting & (~waiting + NumErr'(1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_o <= (waiting != '0);
      pending <= (pending & ~pick) | (new_i & ~(pick & ~pending));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < NumErr; slot++) begin
      if (new_i[slot] && !(pending[slot] && !pick[slot])) begin
        slot_addr[slot] <= new_addr_i[slot];
      end
    end
    for (int slot = 0; slot < NumErr; slot++) begin
      if (pick[slot]) begin
        addr_o <= pending[slot] ? slot_addr[slot] : new_addr_i[slot];
        kind_o <= (slot < NumWindow) ? DmaErrWindow : DmaErrBus;
      end
    end
  end

endmodule
