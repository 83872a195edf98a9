// =============================================================================
// sgof_dma_cmd_reg_chk.sv : handshake assertions of a command port register
// =============================================================================

module sgof_dma_cmd_reg_chk
  import sgof_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     stop_i,
    input logic     port_valid,
    input logic     port_ready,
    input logic     chan_valid,
    input logic     chan_ready,
    input dma_cmd_t chan_cmd
);

  // One command at a time, taken at the port only while the channel is free
  a_one_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chan_valid |-> !port_ready);

  // The cycle after a reset looks back into it, so the look-back waits a cycle
  a_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && port_ready |-> $past(chan_ready));

  // A command waits unchanged until its channel takes it or a stop drops it
  a_held_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_valid && !chan_ready && !stop_i |=> chan_valid && $stable(
      chan_cmd
  ));

  a_dropped_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chan_valid && stop_i |=> !chan_valid);

endmodule

bind sgof_dma_cmd_reg sgof_dma_cmd_reg_chk u_sgof_dma_cmd_reg_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .stop_i    (stop_i),
    .port_valid(port.valid),
    .port_ready(port.ready),
    .chan_valid(chan.valid),
    .chan_ready(chan.ready),
    .chan_cmd  (chan.cmd)
);
