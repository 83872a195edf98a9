// =============================================================================
// sgof_sgm_agg_lane.sv : path recurrence over 16 disparity lanes
// =============================================================================

// The recurrence is rearranged so that M of q enters one stage late:
// L = min(V - M, C + P2) with V = min(C + t0, C + t1, C + t2) and the terms
// formed in 9 bits, which gives the saturated result because the minimum
// never exceeds t0. The minimum of L over the pixel follows from the minimum of V over the
// lanes, so the lane minimum tree runs in parallel with L.
module sgof_sgm_agg_lane
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
(
    input logic                 clk_i,
    input logic      [Stages:1] valid_i,
    input sgm_slot_t [Stages:1] slot_i,

    // StageTerm
    input logic                  outside_i,  // q outside the frame, L = C
    input cost_vec_t             cost_i,
    input path_vec_t             cost_p1_i,
    input path_vec_t             terms_i,    // L(q) of the slot's group
    input logic      [PathW-1:0] below_i,    // L(q, 16 group - 1)
    input logic      [PathW-1:0] above_i,    // L(q, 16 group + 16)

    // StagePath
    input path_vec_t             cost_p2_i,
    input logic      [PathW-1:0] minimum_i,  // M of q

    // StageMin
    input logic [PathW-1:0] cost_p2_min_i,

    output path_vec_t             path_now_o,     // StagePath
    output path_vec_t             path_o,         // StageWord
    output logic      [PathW-1:0] minimum_now_o,  // StageMin, M of p after the last group
    output logic      [PathW-1:0] minimum_o       // Stages
);

  localparam int unsigned Quads = Lanes / 4;

  function automatic logic [TermW-1:0] min2(input logic [TermW-1:0] a, input logic [TermW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [TermW-1:0] min4(input logic [3:0][TermW-1:0] values);
    return min2(min2(values[0], values[1]), min2(values[2], values[3]));
  endfunction

  // ---------------------------------------------------------------------------
  // Three-way minimum
  // ---------------------------------------------------------------------------
  term_vec_t term_now;
  term_vec_t term_q;
  logic      outside_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PathW-1:0] below;
      logic [PathW-1:0] above;
      logic [TermW-1:0] same;
      logic [TermW-1:0] lower;
      logic [TermW-1:0] upper;

      below = (lane == 0) ? below_i : terms_i[lane-1];
      above = (lane == Lanes - 1) ? above_i : terms_i[lane+1];
      same  = TermW'(cost_i[lane]) + TermW'(terms_i[lane]);
      lower = TermW'(cost_p1_i[lane]) + TermW'(below);
      upper = TermW'(cost_p1_i[lane]) + TermW'(above);

      // No d-1 at d = 0, no d+1 at d = NDISP-1
      if (slot_i[StageTerm].first && lane == 0) begin
        lower = TermMax;
      end
      if (slot_i[StageTerm].last && lane == Lanes - 1) begin
        upper = TermMax;
      end

      term_now[lane] = outside_i ? TermW'(cost_i[lane]) : min2(same, min2(lower, upper));
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i[StageTerm]) begin
      term_q    <= term_now;
      outside_q <= outside_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Path terms and first tree level
  // ---------------------------------------------------------------------------
  logic [PathW-1:0]            limit;
  logic [PathW-1:0]            limit_word_q;
  logic [PathW-1:0]            limit_min_q;
  logic [Quads-1:0][TermW-1:0] quad_now;
  logic [Quads-1:0][TermW-1:0] quad_q;
  logic [TermW-1:0]            term_min_q;

  assign limit = outside_q ? '0 : minimum_i;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      path_now_o[lane] = PathW'(min2(term_q[lane] - TermW'(limit), TermW'(cost_p2_i[lane])));
    end
    for (int quad = 0; quad < Quads; quad++) begin
      quad_now[quad] = min4(term_q[4*quad+:4]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i[StagePath]) begin
      path_o       <= path_now_o;
      quad_q       <= quad_now;
      limit_word_q <= limit;
    end
  end

  // ---------------------------------------------------------------------------
  // Second tree level
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_i[StageWord]) begin
      term_min_q  <= min4(quad_q);
      limit_min_q <= limit_word_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel minimum
  // ---------------------------------------------------------------------------
  logic [TermW-1:0] group_min;
  logic [TermW-1:0] running;

  assign running       = slot_i[StageMin].first ? TermMax : TermW'(minimum_o);
  assign group_min     = min2(term_min_q - TermW'(limit_min_q), TermW'(cost_p2_min_i));
  assign minimum_now_o = PathW'(min2(group_min, running));

  always_ff @(posedge clk_i) begin
    if (valid_i[StageMin]) begin
      minimum_o <= minimum_now_o;
    end
  end

endmodule
