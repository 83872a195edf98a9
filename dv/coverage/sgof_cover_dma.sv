// =============================================================================
// sgof_cover_dma.sv : DMA cover points
// =============================================================================

module sgof_cover_dma
  import sgof_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic window_error
);

  c_error_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_error);

endmodule

bind sgof_dma sgof_cover_dma u_sgof_cover_dma (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .window_error(|{rd_win_err, wr_win_err})
);
