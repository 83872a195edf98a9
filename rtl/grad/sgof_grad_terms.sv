// =============================================================================
// sgof_grad_terms.sv : gradients, constant term and reciprocal pipeline
// =============================================================================

module sgof_grad_terms
  import sgof_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic [Alpha2W-1:0] alpha2_i,

    // Window of one pixel
    input logic                  valid_i,
    input logic                  pad_i,
    input logic                  x_last_i,
    input logic                  y_last_i,
    input sample_t               a00_i,
    input sample_t               a10_i,
    input sample_t               a01_i,
    input sample_t               a11_i,
    input logic       [I2wW-1:0] b00_i,
    input logic       [I2wW-1:0] b10_i,
    input logic       [I2wW-1:0] b01_i,
    input logic       [I2wW-1:0] b11_i,
    input flow_word_t            flow_i,

    output logic  valid_o,
    output beat_t beat_o
);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  localparam int unsigned StCube = 1;
  localparam int unsigned StPair = 2;
  localparam int unsigned StSums = 3;
  localparam int unsigned StGrad = 4;
  localparam int unsigned StProd = 5;
  localparam int unsigned StAcc = 6;
  localparam int unsigned StSum = 7;
  localparam int unsigned StRound = 8;
  localparam int unsigned StConst = 9;
  localparam int unsigned RecipLatency = 8;
  localparam int unsigned StOut = StSum + RecipLatency;

  localparam int unsigned SumW = SampleW + 1;  // corner sums and differences
  localparam int unsigned GSumW = SampleW + 4;  // Gx + 32, Gy + 32, Gt + 32
  localparam int unsigned GShift = SampleFrac - GradFrac + 2;
  localparam int unsigned GRoundW = GSumW - GShift;
  localparam int unsigned ProdW = GradW + FlowW;
  localparam int unsigned SquareW = 2 * GradW - 1;  // Ex = -4096 gives 2^24
  localparam int unsigned AccW = ProdW + 1;
  localparam int unsigned TotalW = ProdW + 2;
  localparam int unsigned RoundW = TotalW - 6;
  localparam int unsigned CShift = 6;

  logic [StOut:1] stage_valid;
  logic [StOut:1] stage_pad;
  logic [StOut:1] stage_load;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stage_valid <= '0;
      stage_pad   <= '0;
    end else begin
      stage_valid <= {stage_valid[StOut-1:1], valid_i};
      stage_pad   <= {stage_pad[StOut-1:1], pad_i};
    end
  end

  assign stage_load = {stage_valid[StOut-1:1] & ~stage_pad[StOut-1:1], valid_i && !pad_i};

  // ---------------------------------------------------------------------------
  // Cube with edge replication
  // ---------------------------------------------------------------------------
  sample_t a00;
  sample_t a10;
  sample_t a01;
  sample_t a11;
  sample_t b00;
  sample_t b10;
  sample_t b01;
  sample_t b11;

  always_ff @(posedge clk_i) begin
    if (stage_load[StCube]) begin
      a00 <= a00_i;
      a10 <= x_last_i ? a00_i : a10_i;
      b00 <= b00_i;
      b10 <= x_last_i ? b00_i : b10_i;
      if (y_last_i) begin
        a01 <= a00_i;
        a11 <= x_last_i ? a00_i : a10_i;
        b01 <= b00_i;
        b11 <= x_last_i ? b00_i : b10_i;
      end else begin
        a01 <= a01_i;
        a11 <= x_last_i ? a01_i : a11_i;
        b01 <= b01_i;
        b11 <= x_last_i ? b01_i : b11_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Corner sums and differences
  // ---------------------------------------------------------------------------
  logic        [SumW-1:0] sum00;
  logic        [SumW-1:0] sum10;
  logic        [SumW-1:0] sum01;
  logic        [SumW-1:0] sum11;
  logic signed [SumW-1:0] diff00;
  logic signed [SumW-1:0] diff10;
  logic signed [SumW-1:0] diff01;
  logic signed [SumW-1:0] diff11;

  always_ff @(posedge clk_i) begin
    if (stage_load[StPair]) begin
      sum00  <= SumW'(a00) + SumW'(b00);
      sum10  <= SumW'(a10) + SumW'(b10);
      sum01  <= SumW'(a01) + SumW'(b01);
      sum11  <= SumW'(a11) + SumW'(b11);
      diff00 <= SumW'(b00) - SumW'(a00);
      diff10 <= SumW'(b10) - SumW'(a10);
      diff01 <= SumW'(b01) - SumW'(a01);
      diff11 <= SumW'(b11) - SumW'(a11);
    end
  end

  // ---------------------------------------------------------------------------
  // Gx, Gy, Gt with the rounding half
  // ---------------------------------------------------------------------------
  localparam logic signed [GSumW-1:0] GHalf = GSumW'(1 << (GShift - 1));

  logic signed [GSumW-1:0] gx_3;
  logic signed [GSumW-1:0] gy_3;
  logic signed [GSumW-1:0] gt_3;

  always_ff @(posedge clk_i) begin
    if (stage_load[StSums]) begin
      gx_3 <= GSumW'(sum10) + GSumW'(sum11) - GSumW'(sum00) - GSumW'(sum01) + GHalf;
      gy_3 <= GSumW'(sum01) + GSumW'(sum11) - GSumW'(sum00) - GSumW'(sum10) + GHalf;
      gt_3 <= GSumW'(diff00) + GSumW'(diff10) + GSumW'(diff01) + GSumW'(diff11) + GHalf;
    end
  end

  // ---------------------------------------------------------------------------
  // Ex, Ey, Et = sat(rnd(G, 6), 13)
  // ---------------------------------------------------------------------------
  // The sums lie in +-4 * 65535, so the rounded value lies in -4096 to 4096
  // and only 4096 needs the clamp.
  function automatic grad_t round_grad(input logic signed [GSumW-1:0] sum);
    logic signed [GRoundW-1:0] scaled;
    scaled = GRoundW'(sum >>> GShift);
    return (scaled[GRoundW-1:GradW-1] == 2'b01) ? grad_t'((1 << (GradW - 1)) - 1) : scaled[GradW-1:0];
  endfunction

  logic       operand_load;
  grad_t      ex_4;
  grad_t      ey_4;
  grad_t      et_4;
  flow_word_t operand_flow;

  assign operand_load = stage_load[StGrad];

  always_ff @(posedge clk_i) begin
    if (operand_load) begin
      ex_4 <= round_grad(gx_3);
      ey_4 <= round_grad(gy_3);
      et_4 <= round_grad(gt_3);
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  flow_word_t                flow_q   [     StOut+1];
  grad_t                     ex_q     [StGrad:StOut];
  grad_t                     ey_q     [StGrad:StOut];

  logic signed [  ProdW-1:0] prod_u;
  logic signed [  ProdW-1:0] prod_v;
  logic        [SquareW-1:0] square_x;
  logic        [SquareW-1:0] square_y;
  grad_t                     et_5;

  always_ff @(posedge clk_i) begin
    if (stage_load[StProd]) begin
      prod_u   <= ex_q[StGrad] * operand_flow.u;
      prod_v   <= ey_q[StGrad] * operand_flow.v;
      square_x <= SquareW'(ex_q[StGrad] * ex_q[StGrad]);
      square_y <= SquareW'(ey_q[StGrad] * ey_q[StGrad]);
      et_5     <= et_4;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums of C and D
  // ---------------------------------------------------------------------------
  // A zero ALPHA2 is taken as one, so that D never reaches zero.
  logic        [Alpha2W-1:0] alpha2;
  logic signed [   AccW-1:0] acc_c;
  logic        [  SquareW:0] acc_d;
  logic signed [  ProdW-1:0] prod_v_6;
  logic        [SquareW-1:0] square_y_6;
  logic signed [ TotalW-1:0] total_c;
  logic        [ DenomW-1:0] denom;

  assign alpha2 = (alpha2_i == '0) ? Alpha2W'(1) : alpha2_i;

  always_ff @(posedge clk_i) begin
    if (stage_load[StAcc]) begin
      acc_c      <= (AccW'(et_5) <<< 7) - AccW'(prod_u);
      acc_d      <= (SquareW + 1)'(alpha2) + (SquareW + 1)'(square_x);
      prod_v_6   <= prod_v;
      square_y_6 <= square_y;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load[StSum]) begin
      total_c <= TotalW'(acc_c) - TotalW'(prod_v_6);
      denom   <= DenomW'(acc_d) + DenomW'(square_y_6);
    end
  end

  // ---------------------------------------------------------------------------
  // C = sat(rnd(total, 6), 23)
  // ---------------------------------------------------------------------------
  localparam logic signed [RoundW-1:0] ConstMax = RoundW'((1 << (ConstW - 1)) - 1);
  localparam logic signed [RoundW-1:0] ConstMin = -RoundW'(1 << (ConstW - 1));

  logic signed [TotalW-1:0] total_half;
  logic signed [RoundW-1:0] rounded;
  const_t                   const_9;

  assign total_half = total_c + TotalW'(1 << (CShift - 1));

  always_ff @(posedge clk_i) begin
    if (stage_load[StRound]) begin
      rounded <= RoundW'(total_half >>> CShift);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load[StConst]) begin
      if (rounded > ConstMax) begin
        const_9 <= ConstW'(ConstMax);
      end else if (rounded < ConstMin) begin
        const_9 <= ConstW'(ConstMin);
      end else begin
        const_9 <= ConstW'(rounded);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal of D
  // ---------------------------------------------------------------------------
  logic                 recip_valid;
  logic [RecipExpW-1:0] recip_exp;
  logic [RecipManW-1:0] recip_man;

  sgof_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(stage_load[StSum+1]),
      .denom_i(denom),
      .valid_o(recip_valid),
      .exp_o  (recip_exp),
      .man_o  (recip_man)
  );

  // ---------------------------------------------------------------------------
  // Delay lines to the output stage
  // ---------------------------------------------------------------------------
  const_t const_q[StConst:StOut];

  assign flow_q[0]        = flow_i;
  assign ex_q[StGrad]     = ex_4;
  assign ey_q[StGrad]     = ey_4;
  assign const_q[StConst] = const_9;

  assign operand_flow     = flow_q[StGrad];

  for (genvar stage = 1; stage <= StOut; stage++) begin : g_flow
    always_ff @(posedge clk_i) begin
      if (stage_load[stage]) begin
        flow_q[stage] <= flow_q[stage-1];
      end
    end
  end

  for (genvar stage = StGrad + 1; stage <= StOut; stage++) begin : g_grad
    always_ff @(posedge clk_i) begin
      if (stage_load[stage]) begin
        ex_q[stage] <= ex_q[stage-1];
        ey_q[stage] <= ey_q[stage-1];
      end
    end
  end

  for (genvar stage = StConst + 1; stage <= StOut; stage++) begin : g_const
    always_ff @(posedge clk_i) begin
      if (stage_load[stage]) begin
        const_q[stage] <= const_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  assign valid_o = stage_valid[StOut];
  assign beat_o = '{
          pad: stage_pad[StOut],
          flow : flow_q[StOut],
          rec: '{
              recip_exp: recip_exp,
              recip_man: recip_man,
              c: const_q[StOut],
              ey: ey_q[StOut],
              ex: ex_q[StOut]
          }
      };

endmodule
