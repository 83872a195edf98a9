// =============================================================================
// sgof_regs_chk.sv : register, queue and hold assertions
// =============================================================================

module sgof_regs_chk
  import sgof_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned CplCountW   = $clog2(CplDepth + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   pready_o,
    input logic [QueueCountW-1:0] queue_count,
    input logic [  CplCountW-1:0] cpl_count,
    input logic                   cpl_ready,
    input logic                   hold_q,
    input logic                   push_accept,
    input logic                   job_active,
    input logic                   fail_latch,
    input logic                   avail,
    input logic                   take,
    input logic                   busy,
    input logic                   abort_req,
    input logic                   cpl_valid,
    input logic [            2:0] irq_status_q,
    input logic [            2:0] irq_enable_q,
    input logic                   irq_o
);

  // Reset
  a_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);

  // Occupancy
  a_queue_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= QueueCountW'(QueueDepth));

  a_cpl_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_count <= CplCountW'(CplDepth));

  a_cpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid |-> cpl_ready);

  // Job start
  a_take_when_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> avail);

  a_avail_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      avail |-> !hold_q && !busy && (queue_count != '0) && (cpl_count < CplCountW'(CplDepth)));

  // Failure hold
  a_hold_queue_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> (queue_count == '0));

  // An accepted push never meets a hold that lasts into the next cycle
  a_push_outside_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_accept |=> !hold_q);

  a_hold_after_latch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_latch |=> hold_q);

  a_abort_when_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_req |-> job_active);

  // Interrupt
  a_irq_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_o == $past(|(irq_status_q & irq_enable_q)));

endmodule

bind sgof_regs sgof_regs_chk u_sgof_regs_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pready_o    (pready_o),
    .queue_count (queue_count),
    .cpl_count   (cpl_count),
    .cpl_ready   (cpl_ready),
    .hold_q      (hold_q),
    .push_accept (push_accept),
    .job_active  (job_active),
    .fail_latch  (fail_latch),
    .avail       (job.avail),
    .take        (job.take),
    .busy        (job.busy),
    .abort_req   (job.abort_req),
    .cpl_valid   (job.cpl_valid),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .irq_o       (irq_o)
);
