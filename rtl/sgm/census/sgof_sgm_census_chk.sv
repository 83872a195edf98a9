// =============================================================================
// sgof_sgm_census_chk.sv : step layout, credit and engine assertions
// =============================================================================

module sgof_sgm_census_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned Rows = 10
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    start,
    input logic                    flush,
    input sgm_cfg_t                cfg,
    input logic                    out_valid,
    input sgm_slot_t               out_slot,
    input logic                    running,
    input logic                    step_active,
    input logic                    step_half_b,
    input logic      [ GroupW-1:0] step_group,
    input logic      [ GroupW-1:0] last_group,
    input logic                    admit,
    input logic                    a_pending,
    input logic                    b_next_valid,
    input logic      [CreditW-1:0] even_credits,
    input logic      [CreditW-1:0] odd_credits,
    input logic                    engine_idle,
    input logic                    engine_reading,
    input logic      [   Rows-1:0] used,
    input logic      [   Rows-1:0] read,
    input logic                    left_write,
    input logic      [        3:0] left_write_slot,
    input logic                    right_write,
    input logic      [        3:0] right_write_slot,
    input logic                    column_push,
    input logic                    column_ready
);

  // ---------------------------------------------------------------------------
  // Step layout
  // ---------------------------------------------------------------------------
  // No slot leaves in the clock after a reset
  a_slot_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> $past(
      rst_ni && step_active
  ) && (out_slot.row_b == $past(
      step_half_b
  )) && (out_slot.group == $past(
      step_group
  )))
  else $error("slot valid outside its place in a step");

  a_half_a_then_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      step_active && !step_half_b && (step_group == last_group) |=>
      step_active && step_half_b && (step_group == '0))
  else $error("A half not followed by its B half");

  a_groups_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      step_active && (step_group != last_group) |=>
      step_active && (step_half_b == $past(
      step_half_b
  )) && (step_group == $past(
      step_group
  ) + 1'b1))
  else $error("gap inside a step");

  a_step_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      step_active && step_half_b && (step_group == last_group) |=>
      !step_active || (!step_half_b && (step_group == '0)));

  a_group_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_active |-> (step_group <= last_group));

  a_last_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running |-> (32'(last_group) + 1 == 32'(cfg.groups)));

  a_first_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> (out_slot.first == (out_slot.group == '0)) &&
      (out_slot.last == (out_slot.group == last_group)));

  // A flush may end a half before its last group
  a_pixel_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      out_valid && !out_slot.last |=> out_valid && (out_slot.x == $past(
      out_slot.x
  )) && (out_slot.row_b == $past(
      out_slot.row_b
  )))
  else $error("pixel changes inside a half");

  a_last_col_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> (out_slot.last_col == (32'(out_slot.x) + 1 == 32'(cfg.width))) &&
      (32'(out_slot.x) < 32'(cfg.width)));

  a_top_row_a_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid && out_slot.row_b |-> !out_slot.top_row);

  a_admit_at_step_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> !step_active || (step_half_b && (step_group == last_group)));

  // ---------------------------------------------------------------------------
  // Idle and flush
  // ---------------------------------------------------------------------------
  a_no_slot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running && !step_active |=> !out_valid)
  else $error("slot valid while the unit is idle");

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> !out_valid && !step_active && !running);

  a_ram_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_idle |-> (read == '0))
  else $error("line RAM read while the census engine is idle");

  // Once a pair runs, rows are written only into slots it does not read
  a_left_write_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      left_write && engine_reading |-> !used[left_write_slot])
  else $error("left row written into slot %0d while the pair reads it", left_write_slot);

  a_right_write_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      right_write && engine_reading |-> !used[right_write_slot])
  else $error("right row written into slot %0d while the pair reads it", right_write_slot);

  // ---------------------------------------------------------------------------
  // Credits and column FIFO
  // ---------------------------------------------------------------------------
  a_even_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) even_credits <= CreditW'(WrCredits))
  else $error("even credit counter out of range");

  a_odd_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) odd_credits <= CreditW'(WrCredits))
  else $error("odd credit counter out of range");

  a_even_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit && a_pending |-> (even_credits != '0));

  a_odd_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit && b_next_valid |-> (odd_credits != '0));

  a_column_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) column_push |-> column_ready)
  else $error("column FIFO pushed while full");

endmodule

bind sgof_sgm_census sgof_sgm_census_chk #(
    .Rows(Rows)
) u_sgof_sgm_census_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start           (ctl.start),
    .flush           (ctl.flush),
    .cfg             (ctl.cfg),
    .out_valid       (out.valid),
    .out_slot        (out.word.slot),
    .running         (u_head.running),
    .step_active     (u_head.step_active),
    .step_half_b     (u_head.step_half_b),
    .step_group      (u_head.step_group),
    .last_group      (u_head.last_group),
    .admit           (u_head.admit),
    .a_pending       (u_head.a_pending),
    .b_next_valid    (u_head.b_next_valid),
    .even_credits    (u_head.even_credits),
    .odd_credits     (u_head.odd_credits),
    .engine_idle     (state == EngineIdle),
    .engine_reading  (state == EngineRun),
    .used            (used),
    .read            (read),
    .left_write      (u_left_lines.write_q),
    .left_write_slot (u_left_lines.write_slot_q),
    .right_write     (u_right_lines.write_q),
    .right_write_slot(u_right_lines.write_slot_q),
    .column_push     (column_valid),
    .column_ready    (u_columns.in_ready_o)
);
