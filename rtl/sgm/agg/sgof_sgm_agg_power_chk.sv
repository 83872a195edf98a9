// =============================================================================
// sgof_sgm_agg_power_chk.sv : aggregator operand hold and idle assertions
// =============================================================================

module sgof_sgm_agg_power_chk
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter int unsigned MaxGroups = 8,
    parameter int unsigned Quads     = 4,
    parameter int unsigned PairW     = 9
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       start,
    input logic                                       flush,
    input sgm_cfg_t                                   cfg,
    input logic                                       in_valid,
    input logic                                       out_valid,
    input logic      [          Stages:1]             valid_q,
    input sgm_slot_t [          Stages:1]             slot_q,
    input logic      [   Stages:StageRam][PixelW-1:0] pixel_q,
    input cost_vec_t [ StageTerm:StageIn]             cost_q,
    input logic      [         Quads-1:0][ CostW-1:0] cost_quad_q,
    input logic      [         CostW-1:0]             cost_min_q,
    input path_vec_t                                  cost_p1_q,
    input path_vec_t                                  cost_p2_q,
    input logic      [StageMin:StageTerm][ PathW-1:0] cost_p2_min_q,
    input path_vec_t                                  left_terms_q,
    input logic      [         PathW-1:0]             left_below_q,
    input logic      [         PathW-1:0]             left_above_q,
    input logic      [         Lanes-1:0][ PairW-1:0] left_pair_q,
    input logic      [         Lanes-1:0][ PairW-1:0] top_pair_q,
    input sum_vec_t                                   sum_q,
    input logic      [               2:0]             line_enable,
    input logic      [               2:0]             skew_enable,
    input logic      [               2:0]             line_staged,
    input logic      [               2:0]             skew_staged,
    input logic      [               2:0]             line_read,
    input logic      [               2:0]             skew_read
);

  // ---------------------------------------------------------------------------
  // Slot pipe and job end
  // ---------------------------------------------------------------------------
  localparam int unsigned DrainClocks = 2 * MaxGroups + 1;
  localparam int unsigned DrainW = $clog2(DrainClocks + 1);

  logic [  Stages:1] slot_valid;
  logic              open;
  logic [      31:0] slots_out;
  logic [      31:0] slots_total;
  logic [DrainW-1:0] drain;
  logic              idle;

  assign slots_total = 32'(cfg.width) * 32'(cfg.height) * 32'(cfg.groups);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= {slot_valid[Stages-1:1], in_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      open      <= 1'b0;
      slots_out <= '0;
    end else if (start) begin
      open      <= 1'b1;
      slots_out <= '0;
    end else if (out_valid) begin
      slots_out <= slots_out + 32'd1;
      open      <= (slots_out + 32'd1 != slots_total);
    end
  end

  // Words staged by the last slots are written after those slots leave, one
  // a clock, so the idle check starts 2 MaxGroups + 1 clocks later.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start || open || (slot_valid != '0)) begin
      drain <= '0;
    end else if (drain != DrainW'(DrainClocks)) begin
      drain <= drain + DrainW'(1);
    end
  end

  assign idle = !open && !start && (slot_valid == '0) && (drain == DrainW'(DrainClocks));

  a_valid_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q == slot_valid)
  else $error("stage valid bits differ from the input slot spacing");

  // ---------------------------------------------------------------------------
  // Operand registers hold without a valid slot
  // ---------------------------------------------------------------------------
  a_input_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid |=> $stable(
      slot_q[StageIn]
  ) && $stable(
      cost_q[StageIn]
  ))
  else $error("input operands loaded without a valid slot");

  for (genvar stage = StageRam; stage <= Stages; stage++) begin : g_stage
    a_slot_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[stage-1] |=> $stable(
        slot_q[stage]
    ) && $stable(
        pixel_q[stage]
    ))
    else $error("stage %0d tag loaded without a valid slot", stage);
  end

  for (genvar stage = StageRam; stage <= StageTerm; stage++) begin : g_cost
    a_cost_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[stage-1] |=> $stable(cost_q[stage]))
    else $error("stage %0d costs loaded without a valid slot", stage);
  end

  a_cost_quad_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageIn] |=> $stable(cost_quad_q))
  else $error("cost minimum tree loaded without a valid slot");

  a_cost_min_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageRam] |=> $stable(cost_min_q))
  else $error("cost minimum loaded without a valid slot");

  a_cost_p1_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageWindow] |=> $stable(cost_p1_q))
  else $error("C + P1 loaded without a valid slot");

  a_cost_p2_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageTerm] |=> $stable(cost_p2_q))
  else $error("C + P2 loaded without a valid slot");

  a_cost_p2_min_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageWindow] |=> $stable(
      cost_p2_min_q[StageTerm]
  ))
  else $error("minimum C + P2 loaded without a valid slot");

  for (genvar stage = StagePath; stage <= StageMin; stage++) begin : g_p2_min
    a_cost_p2_min_stage_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[stage-1] |=> $stable(
        cost_p2_min_q[stage]
    ))
    else $error("stage %0d minimum C + P2 loaded without a valid slot", stage);
  end

  a_left_terms_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageWindow] |=> $stable(
      left_terms_q
  ) && $stable(
      left_below_q
  ) && $stable(
      left_above_q
  ))
  else $error("left path terms loaded without a valid slot");

  a_pair_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageWord] |=> $stable(
      left_pair_q
  ) && $stable(
      top_pair_q
  ))
  else $error("path pair sums loaded without a valid slot");

  a_sum_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[StageMin] |=> $stable(sum_q))
  else $error("sum loaded without a valid slot");

  // ---------------------------------------------------------------------------
  // Path RAMs and skew buffers between jobs
  // ---------------------------------------------------------------------------
  a_idle_rams :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> (line_enable == '0) && (skew_enable == '0) && (line_staged == '0) && (skew_staged == '0))
  else $error("path RAM or skew buffer enabled while no job is open");

  a_idle_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> (line_read == '0) && (skew_read == '0) && !in_valid && (valid_q == '0))
  else $error("aggregator active while no job is open");

endmodule

bind sgof_sgm_agg sgof_sgm_agg_power_chk #(
    .MaxGroups(MAX_DISP / Lanes),
    .Quads    (Quads),
    .PairW    (PairW)
) u_sgof_sgm_agg_power_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start        (ctl.start),
    .flush        (ctl.flush),
    .cfg          (ctl.cfg),
    .in_valid     (in.valid),
    .out_valid    (out.valid),
    .valid_q      (valid_q),
    .slot_q       (slot_q),
    .pixel_q      (pixel_q),
    .cost_q       (cost_q),
    .cost_quad_q  (cost_quad_q),
    .cost_min_q   (cost_min_q),
    .cost_p1_q    (cost_p1_q),
    .cost_p2_q    (cost_p2_q),
    .cost_p2_min_q(cost_p2_min_q),
    .left_terms_q (u_left.terms_q),
    .left_below_q (u_left.below_q),
    .left_above_q (u_left.above_q),
    .left_pair_q  (left_pair_q),
    .top_pair_q   (top_pair_q),
    .sum_q        (sum_q),
    .line_enable  ({|u_top_right.u_line.part_en_q, |u_top.u_line.part_en_q, |u_top_left.u_line.part_en_q}),
    .skew_enable  ({|u_top_right.u_skew.part_en_q, |u_top.u_skew.part_en_q, |u_top_left.u_skew.part_en_q}),
    .line_staged  ({u_top_right.u_line.pending, u_top.u_line.pending, u_top_left.u_line.pending}),
    .skew_staged  ({u_top_right.u_skew.pending, u_top.u_skew.pending, u_top_left.u_skew.pending}),
    .line_read    ({u_top_right.line_read, u_top.line_read, u_top_left.line_read}),
    .skew_read    ({u_top_right.skew_read, u_top.skew_read, u_top_left.skew_read})
);
