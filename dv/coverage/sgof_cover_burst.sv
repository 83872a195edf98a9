// =============================================================================
// sgof_cover_burst.sv : burst split cover points
// =============================================================================

module sgof_cover_burst
  import sgof_pkg::*;
#(
    parameter int unsigned BeatsW = $clog2(MaxBurst + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              sizing,
    input logic [BeatsW-1:0] to_boundary,
    input logic [BeatsW-1:0] to_row_end,
    input logic [  DimW-1:0] beats_left
);

  // Burst cut by the cause of its length
  c_split_4k_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sizing && (to_boundary < to_row_end));

  c_split_row_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      sizing && (to_boundary >= to_row_end) && (beats_left < DimW'(MaxBurst)));

  c_split_16_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      sizing && (to_boundary >= to_row_end) && (beats_left > DimW'(MaxBurst)));

endmodule

bind sgof_dma_burst sgof_cover_burst u_sgof_cover_burst (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .sizing     (state == GenSize),
    .to_boundary(to_boundary),
    .to_row_end (to_row_end),
    .beats_left (beats_left)
);
