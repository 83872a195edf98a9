// =============================================================================
// sgof_iter_stage.sv : one Jacobi iteration over a beat stream
// =============================================================================

module sgof_iter_stage
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = DefaultMaxWidth
) (
    input logic             clk_i,
    input logic             rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [IterW-1:0] iteration_i, // the dither uses bits 3:0
    /* verilator lint_on UNUSEDSIGNAL */

    sgof_pass_if.unit pass,
    sgof_beat_if.dst  in,
    sgof_beat_if.src  out
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PosW = DimW + 2;  // signed centre row
  localparam int unsigned PairW = FlowW + 1;  // sum of two neighbours
  localparam int unsigned QuadW = FlowW + 2;  // sum of four neighbours
  localparam int unsigned AccW = FlowW + 4;  // Au
  localparam int unsigned AvgW = FlowW + GuardBits;  // Ug, 11 fractional bits
  localparam int unsigned AvgDitW = AvgW + 1;  // Ug plus dither
  localparam int unsigned ProdW = GradW + FlowW;  // Ex * ub
  localparam int unsigned NumerW = 32;  // Nr
  localparam int unsigned HalfW = NumerW / 2;
  localparam int unsigned MantW = RecipManW + 1;  // 1024 + m
  localparam int unsigned ScaledW = NumerW + MantW;  // Nr * (1024 + m)
  localparam int unsigned ShiftW = ScaledW + 5;  // with 4 gain bits and a round bit
  localparam int unsigned RateW = 32;  // t
  localparam int unsigned CorrHiW = GradW + HalfW;  // Ex * t[31:16]
  localparam int unsigned CorrLoW = GradW + HalfW + 1;  // Ex * t[15:0] + round
  localparam int unsigned CorrSumW = CorrHiW + 1;
  localparam int unsigned CorrRndW = CorrSumW + HalfW - 11;  // rnd(Ex * t, 11)
  localparam int unsigned CorrW = 20;  // cu, cv
  localparam int unsigned NextW = AvgDitW + 1;  // Ug + d - cu

  // Ug = rnd(Au * 87381, 16), with 87381 = 170 * 2^9 + 341
  localparam int unsigned AvgSplit = 9;
  localparam int signed AvgScaleHigh = 170;
  localparam int signed AvgScaleLow = 341;
  localparam int signed AvgRound = 1 << 15;

  localparam int unsigned RowDepth = MAX_WIDTH / 2;
  localparam int unsigned RecDepth = (MAX_WIDTH + 1) / 2;
  localparam int unsigned RowAddrW = $clog2(RowDepth);
  localparam int unsigned RecAddrW = $clog2(RecDepth);

  // Pipeline steps after the window register
  localparam int unsigned StepSum = 1;
  localparam int unsigned StepQuad = 2;
  localparam int unsigned StepAcc = 3;
  localparam int unsigned StepProd = 4;
  localparam int unsigned StepAvg = 5;
  localparam int unsigned StepBar = 6;
  localparam int unsigned StepGrad = 7;
  localparam int unsigned StepPair = 8;
  localparam int unsigned StepNumer = 9;
  localparam int unsigned StepMant = 10;
  localparam int unsigned StepScale = 11;
  localparam int unsigned StepShift = 12;
  localparam int unsigned StepRate = 13;
  localparam int unsigned StepCorr = 14;
  localparam int unsigned StepRnd = 15;
  localparam int unsigned StepNext = 16;
  localparam int unsigned StepOut = 17;

  function automatic logic [3:0] bayer(input logic [1:0] row, input logic [1:0] col);
    logic [3:0][3:0] table_row;
    case (row)
      2'd0:    table_row = {4'd10, 4'd2, 4'd8, 4'd0};
      2'd1:    table_row = {4'd6, 4'd14, 4'd4, 4'd12};
      2'd2:    table_row = {4'd9, 4'd1, 4'd11, 4'd3};
      default: table_row = {4'd5, 4'd13, 4'd7, 4'd15};
    endcase
    return table_row[col];
  endfunction

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  // Pass control and beats enter through flops, so no port reaches a RAM pin
  // and the stage runs a cycle behind its ports.
  sgof_pass_if pass_q ();

  logic             in_valid_q;
  flow_word_t       in_flow_q;
  record_t          in_rec_q;
  logic       [3:0] dither_step_q;

  sgof_pass_reg u_pass_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in    (pass),
      .out   (pass_q),
      .open_o()
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_q.flush) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dither_step_q <= '0;
    end else begin
      dither_step_q <= iteration_i[3:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (in.valid) begin
      in_flow_q <= in.beat.flow;
      in_rec_q  <= in.beat.rec;
    end
  end

  pass_cfg_t cfg;
  logic      clear;

  assign cfg   = pass_q.cfg;
  assign clear = pass_q.start || pass_q.flush;

  // ---------------------------------------------------------------------------
  // Beat position
  // ---------------------------------------------------------------------------
  // Beat n carries pixel n in and produces the result of pixel n - (W+1),
  // the centre, whose position is derived from the input counters.
  logic        [DimW-1:0] col_q;
  logic        [  DimW:0] row_q;
  logic                   odd_beat_q;
  logic        [DimW-1:0] last_col;
  logic        [DimW-1:0] last_row;
  logic                   wrap_col;
  logic        [DimW-1:0] center_x;
  logic signed [PosW-1:0] center_y;
  logic                   emit_a;
  logic                   real_a;
  logic        [     3:0] dither_a;

  assign last_col = cfg.width - DimW'(1);
  assign last_row = cfg.height - DimW'(1);
  assign wrap_col = (col_q == '0);
  assign center_x = wrap_col ? last_col : col_q - DimW'(1);
  assign center_y = $signed({1'b0, row_q}) - (wrap_col ? PosW'(2) : PosW'(1));
  assign emit_a   = !center_y[PosW-1];
  assign real_a   = emit_a && (center_y < $signed({2'b00, cfg.height}));
  assign dither_a = bayer(center_y[1:0] + dither_step_q[1:0], center_x[1:0] + dither_step_q[3:2]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      col_q      <= '0;
      row_q      <= '0;
      odd_beat_q <= 1'b0;
    end else if (in_valid_q) begin
      odd_beat_q <= !odd_beat_q;
      if (col_q == last_col) begin
        col_q <= '0;
        row_q <= row_q + (DimW + 1)'(1);
      end else begin
        col_q <= col_q + DimW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row and record delay lines
  // ---------------------------------------------------------------------------
  logic [   RowAddrW-1:0] row_last_addr;
  logic [   RecAddrW-1:0] rec_last_addr;
  logic [2*FlowWordW-1:0] rows_out;
  logic [    RecordW-1:0] rec_out;
  logic                   rows_ram_en;
  logic                   rec_ram_en;

  assign row_last_addr = RowAddrW'((cfg.width >> 1) - DimW'(1));
  assign rec_last_addr = RecAddrW'(((cfg.width + DimW'(1)) >> 1) - DimW'(1));

  sgof_iter_delay #(
      .ItemW  (FlowWordW),
      .Depth  (RowDepth),
      .Cascade(1'b1)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .last_addr_i(row_last_addr),
      .odd_delay_i(cfg.width[0]),
      .valid_i    (in_valid_q),
      .odd_beat_i (odd_beat_q),
      .item_i     (in_flow_q),
      .ram_en_o   (rows_ram_en),
      .item_o     (rows_out)
  );

  sgof_iter_delay #(
      .ItemW  (RecordW),
      .Depth  (RecDepth),
      .Cascade(1'b0)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .last_addr_i(rec_last_addr),
      .odd_delay_i(!cfg.width[0]),
      .valid_i    (in_valid_q),
      .odd_beat_i (odd_beat_q),
      .item_i     (in_rec_q),
      .ram_en_o   (rec_ram_en),
      .item_o     (rec_out)
  );

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic             valid_b;
  logic             emit_b;
  logic             real_b;
  logic             left_b;
  logic             right_b;
  logic             top_b;
  logic             bottom_b;
  logic       [3:0] dither_b;
  flow_word_t       flow_b;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_q.flush) begin
      valid_b <= 1'b0;
    end else begin
      valid_b <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      emit_b   <= emit_a;
      real_b   <= real_a;
      left_b   <= (center_x == '0);
      right_b  <= (center_x == last_col);
      top_b    <= (center_y == '0);
      bottom_b <= (center_y == $signed({2'b00, last_row}));
      dither_b <= dither_a;
      flow_b   <= in_flow_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Rows 0 to 2 are north, centre and south, columns 0 to 2 are east, centre
  // and west. The centre pixel sits in win_q[1][1].
  flow_word_t win_q[3][3];

  always_ff @(posedge clk_i) begin
    if (valid_b) begin
      for (int row = 0; row < 3; row++) begin
        win_q[row][2] <= win_q[row][1];
        win_q[row][1] <= win_q[row][0];
      end
      win_q[0][0] <= rows_out[2*FlowWordW-1:FlowWordW];
      win_q[1][0] <= rows_out[FlowWordW-1:0];
      win_q[2][0] <= flow_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline valid and pad
  // ---------------------------------------------------------------------------
  // emit_q marks a beat that leaves the stage, live_q a real pixel. Datapath
  // registers load on live_q, so pad beats leave with stale data.
  logic [ StepOut:0] emit_q;
  logic [StepNext:0] live_q;
  logic              left_q;
  logic              right_q;
  logic              top_q;
  logic              bottom_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_q.flush) begin
      emit_q <= '0;
      live_q <= '0;
    end else begin
      emit_q <= {emit_q[StepOut-1:0], valid_b && emit_b};
      live_q <= {live_q[StepNext-1:0], valid_b && real_b};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_b && real_b) begin
      left_q   <= left_b;
      right_q  <= right_b;
      top_q    <= top_b;
      bottom_q <= bottom_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Record and dither pipeline
  // ---------------------------------------------------------------------------
  record_t    rec_q   [StepNext+1];
  logic [3:0] dither_q[StepBar];

  always_ff @(posedge clk_i) begin
    if (valid_b && real_b) begin
      rec_q[0]    <= rec_out;
      dither_q[0] <= dither_b;
    end
    for (int step = 1; step <= StepNext; step++) begin
      if (live_q[step-1]) begin
        rec_q[step] <= rec_q[step-1];
      end
    end
    for (int step = 1; step < StepBar; step++) begin
      if (live_q[step-1]) begin
        dither_q[step] <= dither_q[step-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared numerator and rate
  // ---------------------------------------------------------------------------
  logic signed [      ProdW-1:0] grad_prod     [2];
  logic signed [        ProdW:0] grad_sum_q;
  logic signed [     NumerW-1:0] numer_q;
  logic        [      MantW-1:0] mant;
  logic signed [HalfW+MantW-1:0] scaled_high_q;
  logic        [HalfW+MantW-1:0] scaled_low_q;
  logic signed [    ScaledW-1:0] scaled_q;
  logic signed [     ShiftW-1:0] shifted_q;
  logic        [      RateW-1:0] shifted_inc;
  logic                          rate_high;
  logic                          rate_low;
  logic signed [      RateW-1:0] rate_q;
  flow_t                         next_flow     [2];

  assign mant        = {1'b1, rec_q[StepNumer].recip_man};
  // t = sat((q + 1) >>> 1, 32), built as (q >>> 1) + q[0] with the limits
  // tested on q itself, so the increment is only 32 bits wide
  assign shifted_inc = shifted_q[RateW:1] + RateW'(shifted_q[0]);
  assign rate_high   = (shifted_q >= ShiftW'(64'sh0000_0000_ffff_ffff));
  assign rate_low    = (shifted_q < -ShiftW'(64'sh0000_0001_0000_0001));

  always_ff @(posedge clk_i) begin
    if (live_q[StepGrad]) begin
      grad_sum_q <= (ProdW + 1)'(grad_prod[0]) + (ProdW + 1)'(grad_prod[1]);
    end
    if (live_q[StepPair]) begin
      numer_q <= NumerW'(grad_sum_q) + (NumerW'($signed(rec_q[StepPair].c)) <<< 6);
    end

    // Nr * (1024 + m), split at bit 16
    if (live_q[StepNumer]) begin
      scaled_high_q <= (HalfW + MantW)'($signed(numer_q[NumerW-1:HalfW])) * $signed((HalfW + MantW)'(mant));
      scaled_low_q  <= (HalfW + MantW)'(numer_q[HalfW-1:0]) * (HalfW + MantW)'(mant);
    end
    if (live_q[StepMant]) begin
      scaled_q <= {
        scaled_high_q + $signed((HalfW + MantW)'(scaled_low_q[HalfW+MantW-1:HalfW])), scaled_low_q[HalfW-1:0]
      };
    end

    // Gain 2^(4-e) with round half up, as q = (Nr * (1024 + m) * 32) >>> e
    // followed by (q + 1) >>> 1, which also covers e <= 4 exactly
    if (live_q[StepScale]) begin
      shifted_q <= $signed({scaled_q, 5'b0}) >>> rec_q[StepScale].recip_exp;
    end
    if (live_q[StepShift]) begin
      if (rate_high) begin
        rate_q <= 32'sh7fff_ffff;
      end else if (rate_low) begin
        rate_q <= 32'sh8000_0000;
      end else begin
        rate_q <= shifted_inc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-component datapath
  // ---------------------------------------------------------------------------
  flow_word_t row_north[3];
  flow_word_t row_south[3];

  always_comb begin
    for (int col = 0; col < 3; col++) begin
      row_north[col] = top_q ? win_q[1][col] : win_q[0][col];
      row_south[col] = bottom_q ? win_q[1][col] : win_q[2][col];
    end
  end

  for (genvar comp = 0; comp < 2; comp++) begin : g_comp

    logic signed [   FlowW-1:0] north;
    logic signed [   FlowW-1:0] south;
    logic signed [   FlowW-1:0] center;
    logic signed [   FlowW-1:0] west;
    logic signed [   FlowW-1:0] east;
    logic signed [   FlowW-1:0] north_west;
    logic signed [   FlowW-1:0] north_east;
    logic signed [   FlowW-1:0] south_west;
    logic signed [   FlowW-1:0] south_east;
    logic signed [   PairW-1:0] north_south_q;
    logic signed [   PairW-1:0] west_east_q;
    logic signed [   PairW-1:0] north_corners_q;
    logic signed [   PairW-1:0] south_corners_q;
    logic signed [   QuadW-1:0] cross_q;
    logic signed [   QuadW-1:0] diag_q;
    logic signed [    AccW-1:0] acc_q;
    logic signed [    AccW+8:0] prod_high_q;
    logic signed [    AccW+9:0] prod_low_q;
    logic signed [    AccW+9:0] avg_sum;
    logic signed [    AvgW-1:0] avg_q;
    logic        [   FlowW-1:0] bar_round;
    logic                       bar_high;
    logic                       bar_low;
    logic signed [   FlowW-1:0] bar_q;
    logic signed [ AvgDitW-1:0] avg_dither_q    [StepNext-StepBar];
    logic signed [   GradW-1:0] grad_bar;
    logic signed [   ProdW-1:0] grad_prod_q;
    logic signed [   GradW-1:0] grad_rate;
    logic signed [ CorrHiW-1:0] corr_high_q;
    logic signed [ CorrLoW-1:0] corr_low_q;
    logic signed [CorrSumW-1:0] corr_sum;
    logic signed [CorrRndW-1:0] corr_rnd_q;
    logic signed [   CorrW-1:0] corr;
    logic signed [   NextW-5:0] next_q;
    flow_t                      next;

    // Edge replication
    assign north      = comp ? row_north[1].v : row_north[1].u;
    assign south      = comp ? row_south[1].v : row_south[1].u;
    assign center     = comp ? win_q[1][1].v : win_q[1][1].u;
    assign west       = left_q ? center : (comp ? win_q[1][2].v : win_q[1][2].u);
    assign east       = right_q ? center : (comp ? win_q[1][0].v : win_q[1][0].u);
    assign north_west = left_q ? north : (comp ? row_north[2].v : row_north[2].u);
    assign north_east = right_q ? north : (comp ? row_north[0].v : row_north[0].u);
    assign south_west = left_q ? south : (comp ? row_south[2].v : row_south[2].u);
    assign south_east = right_q ? south : (comp ? row_south[0].v : row_south[0].u);

    // Au
    always_ff @(posedge clk_i) begin
      if (live_q[0]) begin
        north_south_q   <= PairW'(north) + PairW'(south);
        west_east_q     <= PairW'(west) + PairW'(east);
        north_corners_q <= PairW'(north_west) + PairW'(north_east);
        south_corners_q <= PairW'(south_west) + PairW'(south_east);
      end
      if (live_q[StepSum]) begin
        cross_q <= QuadW'(north_south_q) + QuadW'(west_east_q);
        diag_q  <= QuadW'(north_corners_q) + QuadW'(south_corners_q);
      end
      if (live_q[StepQuad]) begin
        acc_q <= (AccW'(cross_q) <<< 1) + AccW'(diag_q);
      end
    end

    // Ug, ub and Ug + d
    assign avg_sum   = (AccW + 10)'(prod_high_q) + (prod_low_q >>> AvgSplit);
    // rnd(Ug, 4) as (Ug >>> 4) + Ug[3]
    assign bar_round = avg_q[AvgW-1:4] + FlowW'(avg_q[3]);
    assign bar_high  = (avg_q >= AvgW'((32'sd32768 <<< 4) - 32'sd8));
    assign bar_low   = ((AvgW + 1)'(avg_q) < -(AvgW + 1)'((32'sd32768 <<< 4) + 32'sd8));

    always_ff @(posedge clk_i) begin
      if (live_q[StepAcc]) begin
        prod_high_q <= (AccW + 9)'(acc_q) * (AccW + 9)'(AvgScaleHigh);
        prod_low_q  <= (AccW + 10)'(acc_q) * (AccW + 10)'(AvgScaleLow) + (AccW + 10)'(AvgRound);
      end
      if (live_q[StepProd]) begin
        avg_q <= AvgW'(avg_sum >>> (16 - AvgSplit));
      end
      if (live_q[StepAvg]) begin
        if (bar_high) begin
          bar_q <= FlowW'(32767);
        end else if (bar_low) begin
          bar_q <= -FlowW'(32768);
        end else begin
          bar_q <= bar_round;
        end
        avg_dither_q[0] <= AvgDitW'(avg_q) + AvgDitW'({1'b0, dither_q[StepAvg]});
      end
      for (int step = 1; step < StepNext - StepBar; step++) begin
        if (live_q[StepBar+step-1]) begin
          avg_dither_q[step] <= avg_dither_q[step-1];
        end
      end
    end

    // Ex * ub
    assign grad_bar = $signed(comp ? rec_q[StepBar].ey : rec_q[StepBar].ex);

    always_ff @(posedge clk_i) begin
      if (live_q[StepBar]) begin
        grad_prod_q <= ProdW'(grad_bar) * ProdW'(bar_q);
      end
    end

    assign grad_prod[comp] = grad_prod_q;

    // Ex * t, split at bit 16 of t
    assign grad_rate = $signed(comp ? rec_q[StepRate].ey : rec_q[StepRate].ex);
    assign corr_sum = CorrSumW'(corr_high_q) + CorrSumW'(corr_low_q >>> HalfW);

    always_ff @(posedge clk_i) begin
      if (live_q[StepRate]) begin
        corr_high_q <= CorrHiW'(grad_rate) * CorrHiW'($signed(rate_q[RateW-1:HalfW]));
        corr_low_q  <= CorrLoW'(grad_rate) * $signed(CorrLoW'(rate_q[HalfW-1:0])) + CorrLoW'(1024);
      end
      if (live_q[StepCorr]) begin
        corr_rnd_q <= {corr_sum, corr_low_q[HalfW-1:11]};
      end
      if (live_q[StepRnd]) begin
        next_q <= (NextW - 4)'((NextW'(avg_dither_q[StepRnd-StepBar]) - NextW'(corr)) >>> 4);
      end
    end

    // Saturation of cu and u'
    always_comb begin
      if (corr_rnd_q > CorrRndW'((1 << (CorrW - 1)) - 1)) begin
        corr = CorrW'((1 << (CorrW - 1)) - 1);
      end else if (corr_rnd_q < -CorrRndW'(1 << (CorrW - 1))) begin
        corr = -CorrW'(1 << (CorrW - 1));
      end else begin
        corr = CorrW'(corr_rnd_q);
      end
      if (next_q > (NextW - 4)'(32767)) begin
        next = FlowW'(32767);
      end else if (next_q < -(NextW - 4)'(32768)) begin
        next = -FlowW'(32768);
      end else begin
        next = FlowW'(next_q);
      end
    end

    assign next_flow[comp] = next;

  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  beat_t out_beat_q;

  always_ff @(posedge clk_i) begin
    if (live_q[StepNext]) begin
      out_beat_q.flow.u <= next_flow[0];
      out_beat_q.flow.v <= next_flow[1];
      out_beat_q.rec    <= rec_q[StepNext];
    end
    if (emit_q[StepNext]) begin
      out_beat_q.pad <= !live_q[StepNext];
    end
  end

  assign out.valid = emit_q[StepOut];
  assign out.beat  = out_beat_q;

endmodule
