// =============================================================================
// sgof_sgm_regs_chk.sv : stereo register and queue assertions
// =============================================================================

module sgof_sgm_regs_chk
  import sgof_sgm_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(SgmQueueDepth + 1),
    localparam int unsigned CplCountW   = $clog2(SgmCplDepth + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   psel_i,
    input logic                   penable_i,
    input logic                   pready_o,
    input logic                   pslverr_o,
    input logic                   in_map,
    input logic                   write_cycle,
    input logic                   push_request,
    input logic                   push_refused,
    input logic                   push_accept,
    input logic                   abort_request,
    input logic [QueueCountW-1:0] queue_count,
    input logic [  CplCountW-1:0] cpl_count,
    input logic                   cpl_ready,
    input logic                   job_active,
    input logic                   active_q,
    input logic                   start,
    input logic                   abort_req,
    input logic                   record_valid,
    input logic [            2:0] irq_status_q,
    input logic [            2:0] irq_enable_q,
    input logic                   irq_o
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

  // An access cycle in reset gets no PREADY, so the look-back takes rst_ni in
  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> $past(rst_ni && psel_i && penable_i));

  // PSLVERR is formed a cycle ahead and must match the push as it acts
  a_write_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_cycle |-> pslverr_o == (!in_map || push_refused));

  a_read_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && !write_cycle |-> pslverr_o == !in_map);

  // ---------------------------------------------------------------------------
  // Queue and completion FIFO
  // ---------------------------------------------------------------------------
  a_queue_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= QueueCountW'(SgmQueueDepth));

  a_cpl_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_count <= CplCountW'(SgmCplDepth));

  a_cpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_valid |-> cpl_ready);

  a_refused_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_refused |-> (queue_count == QueueCountW'(SgmQueueDepth)) && !start && !abort_request);

  a_push_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_request && !push_refused |-> push_accept);

  a_abort_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_request |=> queue_count == QueueCountW'($past(
      push_accept
  )));

  // ---------------------------------------------------------------------------
  // Job handshake
  // ---------------------------------------------------------------------------
  a_start_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> !active_q && (queue_count != '0) && (cpl_count < CplCountW'(SgmCplDepth)));

  a_start_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && !record_valid |-> !start);

  a_record_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_valid |-> active_q && !start);

  a_abort_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_req |-> job_active && abort_request);

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_o == $past(|(irq_status_q & irq_enable_q)));

endmodule

bind sgof_sgm_regs sgof_sgm_regs_chk u_sgof_sgm_regs_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .in_map       (in_map),
    .write_cycle  (write),
    .push_request (push_request),
    .push_refused (push_refused),
    .push_accept  (push_accept),
    .abort_request(abort_request),
    .queue_count  (queue_count),
    .cpl_count    (cpl_count),
    .cpl_ready    (cpl_ready),
    .job_active   (job_active),
    .active_q     (active_q),
    .start        (start_q),
    .abort_req    (job.abort_req),
    .record_valid (record_valid),
    .irq_status_q (irq_status_q),
    .irq_enable_q (irq_enable_q),
    .irq_o        (irq_o)
);
