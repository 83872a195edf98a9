// =============================================================================
// sgof_cover_seq.sv : sequencer cover points
// =============================================================================

module sgof_cover_seq
  import sgof_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    cpl_valid,
    input result_e cpl_result
);

  c_result_window_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid && cpl_result == ResWinErr);

endmodule

bind sgof_seq sgof_cover_seq u_sgof_cover_seq (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cpl_valid (job.cpl_valid),
    .cpl_result(job.cpl.result)
);
