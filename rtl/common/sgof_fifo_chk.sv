// =============================================================================
// sgof_fifo_chk.sv : FIFO handshake and occupancy assertions
// =============================================================================

module sgof_fifo_chk #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic [Width-1:0]  in_data_i,
    input logic              out_valid_o,
    input logic              out_ready_i,
    input logic [Width-1:0]  out_data_o,
    input logic [CountW-1:0] count_o
);

  // Occupancy
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountW'(Depth));

  // Output stable while stalled
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));

endmodule

bind sgof_fifo sgof_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_sgof_fifo_chk (.*);
