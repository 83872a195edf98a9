// =============================================================================
// sgof_recip.sv : reciprocal by table seed and Newton step
// =============================================================================

module sgof_recip
  import sgof_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 valid_i,
    input  logic [   DenomW-1:0] denom_i,
    output logic                 valid_o,
    output logic [RecipExpW-1:0] exp_o,
    output logic [RecipManW-1:0] man_o
);

  // ---------------------------------------------------------------------------
  // Widths and stages
  // ---------------------------------------------------------------------------
  localparam int unsigned Latency = 8;
  localparam int unsigned IndexW = 6;
  localparam int unsigned MantW = 16;  // q, 1.15
  localparam int unsigned SeedW = 12;  // y0, 0.12
  localparam int unsigned ProdW = 28;  // p = q * y0 < 2^28
  localparam int unsigned CorrW = 17;  // d < 2^17
  localparam int unsigned NewtonW = 29;  // y1 = y0 * d < 2^29
  localparam int unsigned ScaledW = 12;
  localparam int unsigned CorrShift = 11;
  localparam int unsigned RoundShift = 17;

  localparam logic [ProdW:0] ProdOne = (ProdW + 1)'(1) << ProdW;
  localparam logic [NewtonW-1:0] RoundHalf = NewtonW'(1) << (RoundShift - 1);

  logic [Latency:1] stage_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Latency-1:1], valid_i};
    end
  end

  assign valid_o = stage_valid[Latency];

  // ---------------------------------------------------------------------------
  // 1: exponent
  // ---------------------------------------------------------------------------
  function automatic logic [RecipExpW-1:0] msb_index(input logic [DenomW-1:0] value);
    logic [RecipExpW-1:0] index;
    index = '0;
    for (int position = 0; position < DenomW; position++) begin
      if (value[position]) begin
        index = RecipExpW'(position);
      end
    end
    return index;
  endfunction

  logic [DenomW-1:0]    denom_1;
  logic [RecipExpW-1:0] exp_1;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      denom_1 <= denom_i;
      exp_1   <= msb_index(denom_i);
    end
  end

  // ---------------------------------------------------------------------------
  // 2: normalize
  // ---------------------------------------------------------------------------
  logic [    MantW-1:0] mant_2;
  logic [RecipExpW-1:0] exp_2;

  always_ff @(posedge clk_i) begin
    if (stage_valid[1]) begin
      mant_2 <= MantW'((denom_1 << (RecipExpW'(DenomW - 1) - exp_1)) >> (DenomW - MantW));
      exp_2  <= exp_1;
    end
  end

  // ---------------------------------------------------------------------------
  // 3: table seed
  // ---------------------------------------------------------------------------
  logic                 seed_load;
  logic [    SeedW-1:0] seed;
  logic [    MantW-1:0] mant_3;
  logic [    SeedW-1:0] seed_3;
  logic [RecipExpW-1:0] exp_3;

  assign seed_load = stage_valid[2];

  sgof_recip_table u_table (
      .index_i(mant_2[MantW-2-:IndexW]),
      .seed_o (seed)
  );

  always_ff @(posedge clk_i) begin
    if (seed_load) begin
      mant_3 <= mant_2;
      seed_3 <= seed;
      exp_3  <= exp_2;
    end
  end

  // ---------------------------------------------------------------------------
  // 4: p = q * y0
  // ---------------------------------------------------------------------------
  logic [    ProdW-1:0] prod_4;
  logic [    SeedW-1:0] seed_4;
  logic [RecipExpW-1:0] exp_4;

  always_ff @(posedge clk_i) begin
    if (stage_valid[3]) begin
      prod_4 <= ProdW'(mant_3 * seed_3);
      seed_4 <= seed_3;
      exp_4  <= exp_3;
    end
  end

  // ---------------------------------------------------------------------------
  // 5: d = (2^28 - p) >> 11
  // ---------------------------------------------------------------------------
  logic                 newton_load;
  logic [    CorrW-1:0] corr_5;
  logic [    SeedW-1:0] seed_5;
  logic [RecipExpW-1:0] exp_5;

  assign newton_load = stage_valid[4];

  always_ff @(posedge clk_i) begin
    if (newton_load) begin
      corr_5 <= CorrW'((ProdOne - {1'b0, prod_4}) >> CorrShift);
      seed_5 <= seed_4;
      exp_5  <= exp_4;
    end
  end

  // ---------------------------------------------------------------------------
  // 6: y1 = y0 * d
  // ---------------------------------------------------------------------------
  logic [  NewtonW-1:0] newton_6;
  logic [RecipExpW-1:0] exp_6;

  always_ff @(posedge clk_i) begin
    if (stage_valid[5]) begin
      newton_6 <= NewtonW'(seed_5 * corr_5);
      exp_6    <= exp_5;
    end
  end

  // ---------------------------------------------------------------------------
  // 7: round to 12 bits
  // ---------------------------------------------------------------------------
  logic [  ScaledW-1:0] scaled_7;
  logic [RecipExpW-1:0] exp_7;

  always_ff @(posedge clk_i) begin
    if (stage_valid[6]) begin
      scaled_7 <= ScaledW'((newton_6 + RoundHalf) >> RoundShift);
      exp_7    <= exp_6;
    end
  end

  // ---------------------------------------------------------------------------
  // 8: clamp to 1024..2047, drop the leading one
  // ---------------------------------------------------------------------------
  logic [RecipManW-1:0] man_8;
  logic [RecipExpW-1:0] exp_8;

  always_ff @(posedge clk_i) begin
    if (stage_valid[7]) begin
      if (scaled_7[ScaledW-1]) begin
        man_8 <= '1;
      end else if (scaled_7[RecipManW]) begin
        man_8 <= scaled_7[RecipManW-1:0];
      end else begin
        man_8 <= '0;
      end
      exp_8 <= exp_7;
    end
  end

  assign exp_o = exp_8;
  assign man_o = man_8;

endmodule
