// =============================================================================
// sgof_sgm_agg.sv : four-path cost aggregation and path sum
// =============================================================================

module sgof_sgm_agg
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = SgmDefaultMaxWidth,
    parameter int unsigned MAX_DISP  = SgmDefaultMaxDisp
) (
    input logic                clk_i,
    input logic                rst_ni,
          sgof_sgm_ctl_if.unit ctl,
          sgof_sgm_cost_if.dst in,
          sgof_sgm_sum_if.src  out
);

  localparam int unsigned Quads = Lanes / 4;
  localparam int unsigned PairW = PathW + 1;

  // ---------------------------------------------------------------------------
  // Slot pipeline
  // ---------------------------------------------------------------------------
  logic                                    clear;
  logic      [       Stages:1]             valid_q;
  sgm_slot_t [       Stages:1]             slot_q;
  logic      [       Stages:1][PixelW-1:0] pixel;
  logic      [Stages:StageRam][PixelW-1:0] pixel_q;
  logic      [     PixelW-1:0]             a_pixel_q;
  logic      [     PixelW-1:0]             b_pixel_q;

  assign clear = ctl.start || ctl.flush;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctl.flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:StageIn], in.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in.valid) begin
      slot_q[StageIn] <= in.word.slot;
    end
    for (int stage = StageRam; stage <= Stages; stage++) begin
      if (valid_q[stage-1]) begin
        slot_q[stage]  <= slot_q[stage-1];
        pixel_q[stage] <= pixel[stage-1];
      end
    end
  end

  // The skew buffer is indexed by the pixel number from the job start, not by
  // x, so that a new A row never lands on entries the old B row still reads.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      a_pixel_q <= '0;
      b_pixel_q <= '0;
    end else if (valid_q[StageIn] && slot_q[StageIn].last) begin
      if (slot_q[StageIn].row_b) begin
        b_pixel_q <= b_pixel_q + 1'b1;
      end else begin
        a_pixel_q <= a_pixel_q + 1'b1;
      end
    end
  end

  assign pixel[StageIn] = slot_q[StageIn].row_b ? b_pixel_q : a_pixel_q;
  assign pixel[Stages:StageRam] = pixel_q;

  // RAM reads are requested by the slot at the input. No slot of its row
  // passes StageIn in this clock, so its counter already holds its number.
  logic              read_valid;
  logic [PixelW-1:0] read_pixel;

  assign read_valid = in.valid && !ctl.flush;
  assign read_pixel = clear ? '0 : (in.word.slot.row_b ? b_pixel_q : a_pixel_q);

  // ---------------------------------------------------------------------------
  // Costs and penalties
  // ---------------------------------------------------------------------------
  cost_vec_t [ StageTerm:StageIn]            cost_q;
  path_vec_t                                 cost_p1_q;
  path_vec_t                                 cost_p2_q;
  logic      [         Quads-1:0][CostW-1:0] cost_quad_q;
  logic      [         CostW-1:0]            cost_min_q;
  logic      [StageMin:StageTerm][PathW-1:0] cost_p2_min_q;

  function automatic logic [CostW-1:0] cost_min2(input logic [CostW-1:0] a, input logic [CostW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [CostW-1:0] cost_min4(input logic [3:0][CostW-1:0] values);
    return cost_min2(cost_min2(values[0], values[1]), cost_min2(values[2], values[3]));
  endfunction

  always_ff @(posedge clk_i) begin
    if (in.valid) begin
      cost_q[StageIn] <= in.word.cost;
    end
    for (int stage = StageRam; stage <= StageTerm; stage++) begin
      if (valid_q[stage-1]) begin
        cost_q[stage] <= cost_q[stage-1];
      end
    end

    // Lane minimum of C
    if (valid_q[StageIn]) begin
      for (int quad = 0; quad < Quads; quad++) begin
        cost_quad_q[quad] <= cost_min4(cost_q[StageIn][4*quad+:4]);
      end
    end
    if (valid_q[StageRam]) begin
      cost_min_q <= cost_min4(cost_quad_q);
    end

    if (valid_q[StageWindow]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        cost_p1_q[lane] <= PathW'(cost_q[StageWindow][lane]) + PathW'(ctl.cfg.p1);
      end
    end

    if (valid_q[StageTerm]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        cost_p2_q[lane] <= PathW'(cost_q[StageTerm][lane]) + PathW'(ctl.cfg.p2);
      end
    end

    if (valid_q[StageWindow]) begin
      cost_p2_min_q[StageTerm] <= PathW'(cost_min_q) + PathW'(ctl.cfg.p2);
    end
    for (int stage = StagePath; stage <= StageMin; stage++) begin
      if (valid_q[stage-1]) begin
        cost_p2_min_q[stage] <= cost_p2_min_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Paths
  // ---------------------------------------------------------------------------
  path_vec_t left_path;
  path_vec_t top_left_path;
  path_vec_t top_path;
  path_vec_t top_right_path;

  sgof_sgm_agg_left #(
      .MaxDisp(MAX_DISP)
  ) u_left (
      .clk_i        (clk_i),
      .valid_i      (valid_q),
      .slot_i       (slot_q),
      .cost_i       (cost_q[StageTerm]),
      .cost_p1_i    (cost_p1_q),
      .cost_p2_i    (cost_p2_q),
      .cost_p2_min_i(cost_p2_min_q[StageMin]),
      .path_o       (left_path)
  );

  sgof_sgm_agg_upper #(
      .MaxWidth(MAX_WIDTH),
      .MaxDisp (MAX_DISP),
      .Offset  (-1)
  ) u_top_left (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .read_valid_i (read_valid),
      .read_slot_i  (in.word.slot),
      .read_pixel_i (read_pixel),
      .valid_i      (valid_q),
      .slot_i       (slot_q),
      .pixel_i      (pixel),
      .cost_i       (cost_q[StageTerm]),
      .cost_p1_i    (cost_p1_q),
      .cost_p2_i    (cost_p2_q),
      .cost_p2_min_i(cost_p2_min_q[StageMin]),
      .path_o       (top_left_path)
  );

  sgof_sgm_agg_upper #(
      .MaxWidth(MAX_WIDTH),
      .MaxDisp (MAX_DISP),
      .Offset  (0)
  ) u_top (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .read_valid_i (read_valid),
      .read_slot_i  (in.word.slot),
      .read_pixel_i (read_pixel),
      .valid_i      (valid_q),
      .slot_i       (slot_q),
      .pixel_i      (pixel),
      .cost_i       (cost_q[StageTerm]),
      .cost_p1_i    (cost_p1_q),
      .cost_p2_i    (cost_p2_q),
      .cost_p2_min_i(cost_p2_min_q[StageMin]),
      .path_o       (top_path)
  );

  sgof_sgm_agg_upper #(
      .MaxWidth(MAX_WIDTH),
      .MaxDisp (MAX_DISP),
      .Offset  (1)
  ) u_top_right (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .read_valid_i (read_valid),
      .read_slot_i  (in.word.slot),
      .read_pixel_i (read_pixel),
      .valid_i      (valid_q),
      .slot_i       (slot_q),
      .pixel_i      (pixel),
      .cost_i       (cost_q[StageTerm]),
      .cost_p1_i    (cost_p1_q),
      .cost_p2_i    (cost_p2_q),
      .cost_p2_min_i(cost_p2_min_q[StageMin]),
      .path_o       (top_right_path)
  );

  // ---------------------------------------------------------------------------
  // Sum of the paths
  // ---------------------------------------------------------------------------
  logic     [Lanes-1:0][PairW-1:0] left_pair_q;
  logic     [Lanes-1:0][PairW-1:0] top_pair_q;
  sum_vec_t                        sum_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageWord]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        left_pair_q[lane] <= PairW'(left_path[lane]) + PairW'(top_left_path[lane]);
        top_pair_q[lane]  <= PairW'(top_path[lane]) + PairW'(top_right_path[lane]);
      end
    end
    if (valid_q[StageMin]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        sum_q[lane] <= SumW'(left_pair_q[lane]) + SumW'(top_pair_q[lane]);
      end
    end
  end

  assign out.valid     = valid_q[Stages];
  assign out.word.slot = slot_q[Stages];
  assign out.word.sum  = sum_q;

endmodule
