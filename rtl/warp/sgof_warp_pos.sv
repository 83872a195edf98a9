// =============================================================================
// sgof_warp_pos.sv : initial flow rounding, sample positions, clamping
// =============================================================================

module sgof_warp_pos
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic      [DimW-1:0] width_last_i,
    input  logic      [DimW-1:0] height_last_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  warp_pix_t            in_pix_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output warp_pos_t            out_pos_o
);

  logic stage1_valid;
  logic stage2_valid;
  logic stage1_advance;
  logic stage2_advance;
  logic fifo_room;

  assign stage2_advance = !stage2_valid || fifo_room;
  assign stage1_advance = !stage1_valid || stage2_advance;
  assign in_ready_o     = stage1_advance;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      if (stage1_advance) begin
        stage1_valid <= in_valid_i;
      end
      if (stage2_advance) begin
        stage2_valid <= stage1_valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: w = sat(rnd(S, 1), 16)
  // ---------------------------------------------------------------------------
  function automatic flow_t round_half(input logic signed [SumW-1:0] sum);
    logic signed [SumW:0] widened;
    logic signed [SumW:0] rounded;
    widened = {sum[SumW-1], sum};
    rounded = (widened + $signed((SumW + 1)'(1))) >>> 1;
    if (rounded > 32767) begin
      return flow_t'(16'sh7fff);
    end else if (rounded < -32768) begin
      return flow_t'(16'sh8000);
    end
    return flow_t'(rounded);
  endfunction

  logic       [DimW-1:0] stage1_x;
  logic       [DimW-1:0] stage1_y;
  flow_word_t            stage1_w;

  always_ff @(posedge clk_i) begin
    if (stage1_advance && in_valid_i) begin
      stage1_x   <= in_pix_i.x;
      stage1_y   <= in_pix_i.y;
      stage1_w.u <= round_half(in_pix_i.sum_u);
      stage1_w.v <= round_half(in_pix_i.sum_v);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: X = 128 x + wu, Y = 128 y + wv
  // ---------------------------------------------------------------------------
  logic signed [PosW-1:0] stage2_px;
  logic signed [PosW-1:0] stage2_py;
  flow_word_t             stage2_w;

  always_ff @(posedge clk_i) begin
    if (stage2_advance && stage1_valid) begin
      stage2_px <= $signed({2'b00, stage1_x, FlowFrac'(0)}) + PosW'(stage1_w.u);
      stage2_py <= $signed({2'b00, stage1_y, FlowFrac'(0)}) + PosW'(stage1_w.v);
      stage2_w  <= stage1_w;
    end
  end

  // ---------------------------------------------------------------------------
  // Texel indices and clamps
  // ---------------------------------------------------------------------------
  logic signed [IndexW-1:0] index_x;
  logic signed [IndexW-1:0] index_y;
  warp_pos_t                pos;

  assign index_x = IndexW'(stage2_px >>> FlowFrac);
  assign index_y = IndexW'(stage2_py >>> FlowFrac);

  function automatic logic [DimW-1:0] clamp_index(input logic signed [IndexW-1:0] index,
                                                  input logic [DimW-1:0] last);
    if (index < 0) begin
      return '0;
    end else if (index > $signed({2'b00, last})) begin
      return last;
    end
    return DimW'(index);
  endfunction

  always_comb begin
    pos.w  = stage2_w;
    pos.fx = stage2_px[FracW-1:0];
    pos.fy = stage2_py[FracW-1:0];
    pos.xa = clamp_index(index_x, width_last_i);
    pos.xb = clamp_index(index_x + IndexW'(1), width_last_i);
    pos.ya = clamp_index(index_y, height_last_i);
    pos.yb = clamp_index(index_y + IndexW'(1), height_last_i);
  end

  sgof_fifo #(
      .Width($bits(warp_pos_t)),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (stage2_valid),
      .in_ready_o (fifo_room),
      .in_data_i  (pos),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_pos_o),
      .count_o    ()
  );

endmodule
