// =============================================================================
// sgof_cover.sv : engine cover points bound into the top level
// =============================================================================

module sgof_cover
  import sgof_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             pass_start,
    input pass_kind_e       pass_kind,
    input logic       [3:0] active_stages,
    input logic             cpl_valid,
    input result_e          cpl_result,
    input logic             queue_full,
    input logic             cpl_ready,
    input logic             fill_hit,
    input logic             fill_miss,
    input logic             fill_conflict,
    input logic             r_error,
    input logic             b_error
);

  logic iter_start;

  assign iter_start = pass_start && (pass_kind inside {PassFirst, PassLater});

  // ===========================================================================
  // Passes
  // ===========================================================================
  c_pass_pyramid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_start && pass_kind == PassPyr);

  c_pass_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_start && pass_kind == PassFirst);

  c_pass_later :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_start && pass_kind == PassLater);

  // ===========================================================================
  // Active stage counts
  // ===========================================================================
  // Counts above NUM_STAGES are reached only in the builds that have them
  c_stages_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd1);

  c_stages_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd2);

  c_stages_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd3);

  c_stages_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd4);

  c_stages_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd5);

  c_stages_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd6);

  c_stages_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd7);

  c_stages_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iter_start && active_stages == 4'd8);

  // ===========================================================================
  // Job results
  // ===========================================================================
  // A window error needs a burst outside a validated descriptor's buffers, so
  // it is covered in the sequencer and DMA units, whose testbenches inject it
  c_result_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid && cpl_result == ResDone);

  c_result_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid && cpl_result == ResInvalid);

  c_result_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid && cpl_result == ResBusErr);

  c_result_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid && cpl_result == ResAborted);

  // ===========================================================================
  // Queue and completion FIFO
  // ===========================================================================
  c_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_full);

  c_cpl_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !cpl_ready);

  // ===========================================================================
  // Warp cache
  // ===========================================================================
  // A conflict is a miss on a set that queued requests still read, which the
  // cache serves with a side fill
  c_fill_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_hit);

  c_fill_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_miss);

  c_fill_conflict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_conflict);

  // ===========================================================================
  // Error sources
  // ===========================================================================
  c_error_r :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_error);

  c_error_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_error);

endmodule

bind sgof_top sgof_cover u_sgof_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pass_start   (pass.start),
    .pass_kind    (pass.cfg.kind),
    .active_stages(pass.cfg.active_stages),
    .cpl_valid    (job.cpl_valid),
    .cpl_result   (job.cpl.result),
    .queue_full   (u_regs.queue_full),
    .cpl_ready    (u_regs.cpl_ready),
    .fill_hit     (u_warp.u_tag.req_push_o && |(u_warp.u_tag.held_used & u_warp.u_tag.hit)),
    .fill_miss    (u_warp.u_tag.issue_fill && !u_warp.u_tag.issue_side),
    .fill_conflict(u_warp.u_tag.issue_side),
    .r_error      (|u_dma.rd_bus_err),
    .b_error      (u_dma.b_err)
);
