// =============================================================================
// sgof_sgm_select_min.sv : left disparity running minimum
// =============================================================================

// Each candidate carries the sums of its two neighbour disparities through the
// tree, so the parabola points need no lane select after the minimum is known.
// The upper neighbour of lane 15 is lane 0 of the next group, which the merge
// fills in one slot later.
module sgof_sgm_select_min
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned SeqW = 9
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Slot
    input logic                  valid_i,
    input logic                  row_b_i,
    input logic     [  DimW-1:0] x_i,
    input logic     [GroupW-1:0] group_i,
    input logic                  first_i,
    input logic                  last_i,
    input logic     [  SeqW-1:0] seq_i,
    input sum_vec_t              sum_i,

    // Pixel result
    output logic                valid_o,
    output logic                row_b_o,
    output logic [    DimW-1:0] x_o,
    output logic [    SeqW-1:0] seq_o,
    output logic [DispIdxW-1:0] disp_o,
    output logic [    SumW-1:0] below_o,
    output logic [    SumW-1:0] best_o,
    output logic [    SumW-1:0] above_o
);

  typedef struct packed {
    logic              row_b;
    logic [DimW-1:0]   x;
    logic [GroupW-1:0] group;
    logic              first;
    logic              last;
  } tag_t;

  typedef struct packed {
    logic [SumW-1:0]  value;
    logic [SumW-1:0]  below;
    logic [SumW-1:0]  above;
    logic [LaneW-1:0] lane;
  } candidate_t;

  function automatic candidate_t pick(candidate_t low, candidate_t high);
    return (high.value < low.value) ? high : low;
  endfunction

  candidate_t                leaf            [  Lanes];
  candidate_t                level1          [Lanes/2];
  candidate_t                level2          [Lanes/4];
  candidate_t                level3          [Lanes/8];
  candidate_t                group_min;

  logic       [    SumW-1:0] prev_top_q;

  logic                      quarter_valid_q;
  tag_t                      quarter_tag_q;
  logic       [    SeqW-1:0] quarter_seq_q;
  logic       [    SumW-1:0] quarter_lane0_q;
  candidate_t                quarter_q       [Lanes/4];

  logic                      group_valid_q;
  tag_t                      group_tag_q;
  logic       [    SeqW-1:0] group_seq_q;
  logic       [    SumW-1:0] group_lane0_q;
  candidate_t                group_q;

  logic                      take;
  logic                      pending_q;
  logic                      done_q;
  logic       [    SumW-1:0] best_value_q;
  logic       [    SumW-1:0] best_below_q;
  logic       [    SumW-1:0] best_above_q;
  logic       [DispIdxW-1:0] best_disp_q;
  logic                      row_b_q;
  logic       [    DimW-1:0] x_q;
  logic       [    SeqW-1:0] seq_q;

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      prev_top_q <= sum_i[Lanes-1];
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_leaf
    assign leaf[lane].value = sum_i[lane];
    assign leaf[lane].lane  = LaneW'(lane);
    if (lane == 0) begin : g_first
      assign leaf[lane].below = prev_top_q;
    end else begin : g_inner_below
      assign leaf[lane].below = sum_i[lane-1];
    end
    if (lane == Lanes - 1) begin : g_last
      assign leaf[lane].above = '0;
    end else begin : g_inner_above
      assign leaf[lane].above = sum_i[lane+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Tree, first two levels
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < Lanes / 2; i++) begin
      level1[i] = pick(leaf[2*i], leaf[2*i+1]);
    end
    for (int unsigned i = 0; i < Lanes / 4; i++) begin
      level2[i] = pick(level1[2*i], level1[2*i+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      quarter_valid_q <= 1'b0;
    end else begin
      quarter_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      quarter_tag_q   <= '{row_b: row_b_i, x: x_i, group: group_i, first: first_i, last: last_i};
      quarter_seq_q   <= seq_i;
      quarter_lane0_q <= sum_i[0];
      quarter_q       <= level2;
    end
  end

  // ---------------------------------------------------------------------------
  // Tree, last two levels
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < Lanes / 8; i++) begin
      level3[i] = pick(quarter_q[2*i], quarter_q[2*i+1]);
    end
    group_min = pick(level3[0], level3[1]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= quarter_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (quarter_valid_q) begin
      group_tag_q   <= quarter_tag_q;
      group_seq_q   <= quarter_seq_q;
      group_lane0_q <= quarter_lane0_q;
      group_q       <= group_min;
    end
  end

  // ---------------------------------------------------------------------------
  // Running merge over the groups
  // ---------------------------------------------------------------------------
  // A later group wins only on a strictly smaller sum, so ties keep the
  // smaller disparity.
  assign take = group_tag_q.first || (group_q.value < best_value_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      done_q <= 1'b0;
    end else begin
      done_q <= group_valid_q && group_tag_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_q) begin
      if (take) begin
        best_value_q <= group_q.value;
        best_below_q <= group_q.below;
        best_above_q <= group_q.above;
        best_disp_q  <= {group_tag_q.group, group_q.lane};
        pending_q    <= (group_q.lane == LaneW'(Lanes - 1));
      end else if (pending_q) begin
        best_above_q <= group_lane0_q;
        pending_q    <= 1'b0;
      end
      row_b_q <= group_tag_q.row_b;
      x_q     <= group_tag_q.x;
      seq_q   <= group_seq_q;
    end
  end

  assign valid_o = done_q;
  assign row_b_o = row_b_q;
  assign x_o     = x_q;
  assign seq_o   = seq_q;
  assign disp_o  = best_disp_q;
  assign below_o = best_below_q;
  assign best_o  = best_value_q;
  assign above_o = best_above_q;

endmodule
