// =============================================================================
// sgof_sgm_agg_left.sv : left path with per-row previous pixel
// =============================================================================

module sgof_sgm_agg_left
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter int unsigned MaxDisp = SgmDefaultMaxDisp
) (
    input logic                 clk_i,
    input logic      [Stages:1] valid_i,
    input sgm_slot_t [Stages:1] slot_i,

    input cost_vec_t             cost_i,        // StageTerm
    input path_vec_t             cost_p1_i,     // StageTerm
    input path_vec_t             cost_p2_i,     // StagePath
    input logic      [PathW-1:0] cost_p2_min_i, // StageMin

    output path_vec_t path_o  // StageWord
);

  localparam int unsigned MaxGroups = MaxDisp / Lanes;
  localparam int unsigned Rows = 2;
  localparam int unsigned GroupIndexW = (MaxGroups > 1) ? $clog2(MaxGroups) : 1;

  // ---------------------------------------------------------------------------
  // Previous pixel of each row
  // ---------------------------------------------------------------------------
  // Flops, because at G = 2 a group is read two clocks after the previous
  // pixel wrote the group above it.
  path_vec_t                   line_q       [Rows] [MaxGroups];
  logic      [      PathW-1:0] pixel_min_q  [Rows];

  logic                        window_row;
  logic      [GroupIndexW-1:0] window_group;
  logic                        path_row;
  logic      [GroupIndexW-1:0] path_group;

  assign window_row   = slot_i[StageWindow].row_b;
  assign window_group = GroupIndexW'(slot_i[StageWindow].group);
  assign path_row     = slot_i[StagePath].row_b;
  assign path_group   = GroupIndexW'(slot_i[StagePath].group);

  // ---------------------------------------------------------------------------
  // Terms of q
  // ---------------------------------------------------------------------------
  path_vec_t             terms_q;
  logic      [PathW-1:0] below_q;
  logic      [PathW-1:0] above_q;

  // The wrapped neighbours of the first and last groups are masked in the lane
  always_ff @(posedge clk_i) begin
    if (valid_i[StageWindow]) begin
      terms_q <= line_q[window_row][window_group];
      below_q <= line_q[window_row][window_group-1'b1][Lanes-1];
      above_q <= line_q[window_row][window_group+1'b1][0];
    end
  end

  // ---------------------------------------------------------------------------
  // Recurrence
  // ---------------------------------------------------------------------------
  path_vec_t             path_now;
  logic      [PathW-1:0] minimum_now;

  sgof_sgm_agg_lane u_lane (
      .clk_i        (clk_i),
      .valid_i      (valid_i),
      .slot_i       (slot_i),
      .outside_i    (slot_i[StageTerm].x == '0),
      .cost_i       (cost_i),
      .cost_p1_i    (cost_p1_i),
      .terms_i      (terms_q),
      .below_i      (below_q),
      .above_i      (above_q),
      .cost_p2_i    (cost_p2_i),
      .minimum_i    (pixel_min_q[path_row]),
      .cost_p2_min_i(cost_p2_min_i),
      .path_now_o   (path_now),
      .path_o       (path_o),
      .minimum_now_o(minimum_now),
      .minimum_o    ()
  );

  // ---------------------------------------------------------------------------
  // Pixel update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_i[StagePath]) begin
      line_q[path_row][path_group] <= path_now;
    end
    if (valid_i[StageMin] && slot_i[StageMin].last) begin
      pixel_min_q[slot_i[StageMin].row_b] <= minimum_now;
    end
  end

endmodule
