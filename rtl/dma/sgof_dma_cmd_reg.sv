// =============================================================================
// sgof_dma_cmd_reg.sv : command port register of a DMA channel
// =============================================================================

// The port ready is made a cycle ahead from the channel ready, so a command
// is taken only while its channel is free and then waits here for one cycle.
// A command that finds the channel stopped is dropped under the stop.
module sgof_dma_cmd_reg
  import sgof_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,

    sgof_dma_cmd_if.dma port,
    sgof_dma_cmd_if.ctl chan,

    output logic busy_o
);

  logic     ready_q;
  logic     valid_q;
  dma_cmd_t cmd_q;
  logic     take;
  logic     held;

  assign take = port.valid && ready_q;
  assign held = valid_q && !chan.ready && !stop_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b1;
      valid_q <= 1'b0;
    end else begin
      ready_q <= chan.ready && !take && !valid_q;
      valid_q <= take || held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      cmd_q <= port.cmd;
    end
  end

  assign port.ready = ready_q;
  assign port.done  = chan.done;
  assign chan.valid = valid_q;
  assign chan.cmd   = cmd_q;
  assign busy_o     = valid_q;

endmodule
