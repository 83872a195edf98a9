// =============================================================================
// sgof_regs_chk.sv : register, queue and hold assertions
// =============================================================================

module sgof_regs_chk
  import sgof_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned CplCountW   = $clog2(CplDepth + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pready_o,
    input logic                      pslverr_o,
    input logic                      in_map,
    input logic                      push_refused,
    input logic                      write_cycle,
    input logic    [QueueCountW-1:0] queue_count,
    input logic    [  CplCountW-1:0] cpl_count,
    input logic                      cpl_ready,
    input logic                      hold_q,
    input logic                      push_accept,
    input logic                      job_active,
    input logic                      active_q,
    input logic                      fail_latch,
    input logic                      start,
    input logic                      abort,
    input logic                      fail_in,
    input logic                      record_valid,
    input result_e                   record_result,
    input logic                      aborted_q,
    input logic    [            2:0] irq_status_q,
    input logic    [            2:0] irq_enable_q,
    input logic                      irq_o
);

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);

  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && !pready_o |=> pready_o);

  a_ready_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |=> !pready_o);

  // PSLVERR is formed a cycle ahead and must match the push as it acts
  a_error_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_cycle |-> pslverr_o == (!in_map || push_refused));

  a_read_error_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && !write_cycle |-> pslverr_o == !in_map);

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  a_queue_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= QueueCountW'(QueueDepth));

  a_cpl_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_count <= CplCountW'(CplDepth));

  a_cpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_valid |-> cpl_ready);

  // ---------------------------------------------------------------------------
  // Job handshake
  // ---------------------------------------------------------------------------
  a_start_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> !active_q && !hold_q && (queue_count != '0) && (cpl_count < CplCountW'(CplDepth)));

  a_start_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && !record_valid |-> !start);

  a_record_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_valid |-> active_q && !start);

  a_fail_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_in |-> active_q && !record_valid);

  // No abort leaves in the cycle after a reset
  a_abort_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |-> $past(rst_ni && job_active));

  // The sequencer aborts only on an abort from here
  a_abort_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && (record_result == ResAborted) |-> aborted_q);

  // ---------------------------------------------------------------------------
  // Failure hold
  // ---------------------------------------------------------------------------
  a_hold_queue_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> (queue_count == '0));

  // An accepted push never meets a hold that lasts into the next cycle
  a_push_outside_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_accept |=> !hold_q);

  a_hold_after_latch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_latch |=> hold_q);

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_o == $past(|(irq_status_q & irq_enable_q)));

endmodule

bind sgof_regs sgof_regs_chk u_sgof_regs_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .in_map       (in_map),
    .push_refused (push_refused_hold || push_refused_full),
    .write_cycle  (write),
    .queue_count  (queue_count),
    .cpl_count    (cpl_count),
    .cpl_ready    (cpl_ready),
    .hold_q       (hold_q),
    .push_accept  (push_accept),
    .job_active   (job_active),
    .active_q     (active_q),
    .fail_latch   (fail_latch),
    .start        (start_q),
    .abort        (abort_q),
    .fail_in      (fail_in_q),
    .record_valid (record_valid_q),
    .record_result(record_q.result),
    .aborted_q    (aborted_q),
    .irq_status_q (irq_status_q),
    .irq_enable_q (irq_enable_q),
    .irq_o        (irq_o)
);
