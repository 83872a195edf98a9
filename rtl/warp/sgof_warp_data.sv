// =============================================================================
// sgof_warp_data.sv : latency FIFO, texel banks and bilinear interpolation
// =============================================================================

module sgof_warp_data
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH = DefaultMaxWidth,
    localparam int unsigned NumLines  = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64,
    localparam int unsigned LineIdxW  = (NumLines > 1) ? $clog2(NumLines) : 1,
    localparam int unsigned BankAddrW = SlotW - 1 + LineIdxW + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         req_push_i,
    input  warp_req_t                    req_i,
    output logic                         retire_o,
    output warp_retire_t                 retire_lines_o,
    input  logic         [ FillSeqW-1:0] fills_done_i,
    input  logic                         bank_we_i,
    input  logic         [ BankSelW-1:0] bank_sel_i,
    input  logic         [BankAddrW-1:0] bank_addr_i,
    input  logic                         bank_side_i,
    input  logic         [  LatPtrW-1:0] side_addr_i,
    input  logic         [ AxiDataW-1:0] bank_wdata_i,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output warp_sample_t                 out_sample_o
);

  localparam int unsigned BankDepth = NumLines * Slots;  // line column in the top bits
  localparam int unsigned LatCountW = $clog2(LatDepth + 1);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned PipeDepth = 5;
  localparam int unsigned PipeCountW = $clog2(PipeDepth + 1);
  localparam int unsigned SumOutW = ProductW + 1;

  // ---------------------------------------------------------------------------
  // Latency FIFO
  // ---------------------------------------------------------------------------
  // The RAM output register is the head of the queue. A word written in this
  // cycle is read at the earliest in the next one.
  logic      [  LatPtrW-1:0] lat_wr_ptr;
  logic      [  LatPtrW-1:0] lat_rd_ptr;
  logic      [LatCountW-1:0] lat_count;
  logic                      lat_read;
  logic                      head_valid;
  warp_req_t                 head;
  logic                      retire;

  assign lat_read = (lat_count != '0) && (!head_valid || retire);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      lat_wr_ptr <= '0;
      lat_rd_ptr <= '0;
      lat_count  <= '0;
      head_valid <= 1'b0;
    end else begin
      lat_wr_ptr <= lat_wr_ptr + LatPtrW'(req_push_i);
      lat_rd_ptr <= lat_rd_ptr + LatPtrW'(lat_read);
      lat_count  <= lat_count + LatCountW'(req_push_i) - LatCountW'(lat_read);
      if (lat_read) begin
        head_valid <= 1'b1;
      end else if (retire) begin
        head_valid <= 1'b0;
      end
    end
  end

  sgof_ram_1r1w #(
      .Depth(LatDepth),
      .Width($bits(warp_req_t))
  ) u_latency (
      .clk_i  (clk_i),
      .we_i   (req_push_i),
      .waddr_i(lat_wr_ptr),
      .wdata_i(req_i),
      .re_i   (lat_read),
      .raddr_i(lat_rd_ptr),
      .rdata_o(head)
  );

  // ---------------------------------------------------------------------------
  // Bank reads for the head request
  // ---------------------------------------------------------------------------
  // Bank {row parity, word parity}. The two rows of a pixel differ in parity
  // and so do the two 16-byte words, so each bank serves one texel word, from
  // the cache or from the request's side slot.
  logic [  LineIdxW+1:0] word_a;
  logic [  LineIdxW+1:0] word_b;
  logic [  NumBanks-1:0] bank_read;
  logic [  NumBanks-1:0] bank_side;
  logic [  NumBanks-1:0] bank_busy;
  logic [ BankAddrW-1:0] bank_raddr    [NumBanks];
  logic [  AxiDataW-1:0] cache_rdata   [NumBanks];
  logic [  AxiDataW-1:0] side_rdata    [NumBanks];
  logic [  AxiDataW-1:0] bank_rdata    [NumBanks];
  logic [  NumBanks-1:0] s1_side;
  logic                  fills_ready;
  logic                  bank_conflict;
  logic                  out_space;
  logic [ OutCountW-1:0] out_count;
  logic [PipeCountW-1:0] pipe_count;
  logic [  FillSeqW-1:0] fill_lag;

  assign word_a = head.xa[WordShift+:LineIdxW+2];
  assign word_b = head.xb[WordShift+:LineIdxW+2];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam logic RowParity = 1'(bank >> 1);
    localparam logic WordParity = 1'(bank);

    logic              row_a;
    logic              word_is_a;
    logic [ SlotW-2:0] slot_pair;
    logic [LineIdxW:0] word_place;
    logic [       1:0] line;
    logic              cache_write;
    logic              side_write;
    logic              cache_en;
    logic              side_en;

    // Line index of the word: row b adds 2, the column of xb adds 1 when the
    // two columns lie in different lines.
    assign row_a = (head.ya_slot[0] == RowParity);
    assign word_is_a = (word_a[0] == WordParity);
    assign slot_pair = row_a ? head.ya_slot[SlotW-1:1] : head.yb_slot[SlotW-1:1];
    assign word_place = word_is_a ? word_a[1+:LineIdxW+1] : word_b[1+:LineIdxW+1];
    assign line = {!row_a, !word_is_a && (head.xa[ByteW-1:LineShift] != head.xb[ByteW-1:LineShift])};

    assign bank_read[bank]  = (row_a || (head.yb_slot[0] == RowParity))
                           && (word_is_a || (word_b[0] == WordParity));
    assign bank_side[bank] = head.side[line];
    assign bank_raddr[bank] = {word_place[LineIdxW:1], slot_pair, word_place[0]};

    assign cache_write = bank_we_i && !bank_side_i && (bank_sel_i == BankSelW'(bank));
    assign side_write = bank_we_i && bank_side_i && (bank_sel_i == BankSelW'(bank));
    assign cache_en = cache_write || (retire && bank_read[bank] && !bank_side[bank]);
    assign side_en = side_write || (retire && bank_read[bank] && bank_side[bank]);

    // A fill write owns its RAM for the cycle.
    assign bank_busy[bank] = bank_read[bank] && (bank_side[bank] ? side_write : cache_write);

    sgof_ram_sp #(
        .Depth(BankDepth),
        .Width(AxiDataW)
    ) u_bank (
        .clk_i  (clk_i),
        .en_i   (cache_en),
        .we_i   (cache_write),
        .addr_i (cache_write ? bank_addr_i : bank_raddr[bank]),
        .wdata_i(bank_wdata_i),
        .rdata_o(cache_rdata[bank])
    );

    sgof_ram_sp #(
        .Depth(LatDepth),
        .Width(AxiDataW)
    ) u_side (
        .clk_i  (clk_i),
        .en_i   (side_en),
        .we_i   (side_write),
        .addr_i (side_write ? side_addr_i : head.side_slot),
        .wdata_i(bank_wdata_i),
        .rdata_o(side_rdata[bank])
    );

    assign bank_rdata[bank] = s1_side[bank] ? side_rdata[bank] : cache_rdata[bank];
  end

  assign fill_lag = fills_done_i - head.need;
  assign fills_ready = !fill_lag[FillSeqW-1];
  assign bank_conflict = |bank_busy;
  assign out_space = ({1'b0, out_count} + (OutCountW + 1)'(pipe_count)) < (OutCountW + 1)'(OutDepth);
  assign retire = head_valid && fills_ready && !bank_conflict && out_space;

  // Lines whose queued reference ends
  assign retire_o = retire;
  assign retire_lines_o.cached = head.cached;
  assign retire_lines_o.col_b = LineColW'(head.xb >> LineShift);
  assign retire_lines_o.col_a = LineColW'(head.xa >> LineShift);
  assign retire_lines_o.yb_slot = head.yb_slot;
  assign retire_lines_o.ya_slot = head.ya_slot;

  // ---------------------------------------------------------------------------
  // Interpolation pipeline
  // ---------------------------------------------------------------------------
  logic [PipeDepth-1:0] stage_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stage_valid <= '0;
      pipe_count  <= '0;
    end else begin
      stage_valid <= {stage_valid[PipeDepth-2:0], retire};
      pipe_count  <= pipe_count + PipeCountW'(retire) - PipeCountW'(stage_valid[PipeDepth-1]);
    end
  end

  // Stage 1: bank words arrive
  logic                   s1_row_a;
  logic                   s1_row_b;
  logic                   s1_wide;
  logic       [      4:0] s1_xa;
  logic       [      4:0] s1_xb;
  logic       [FracW-1:0] s1_fx;
  logic       [FracW-1:0] s1_fy;
  flow_word_t             s1_w;

  always_ff @(posedge clk_i) begin
    if (retire) begin
      s1_side  <= bank_read & bank_side;
      s1_row_a <= head.ya_slot[0];
      s1_row_b <= head.yb_slot[0];
      s1_wide  <= head.wide;
      s1_xa    <= head.xa[4:0];
      s1_xb    <= head.xb[4:0];
      s1_fx    <= head.fx;
      s1_fy    <= head.fy;
      s1_w     <= head.w;
    end
  end

  // Level 0 bytes are read as 256 * byte
  function automatic sample_t texel(input logic [AxiDataW-1:0] word, input logic [3:0] byte_index,
                                    input logic wide);
    if (wide) begin
      return word[byte_index[3:1]*SampleW+:SampleW];
    end
    return {word[byte_index*PixW+:PixW], PixW'(0)};
  endfunction

  // Stage 2: texels and complementary fractions
  sample_t              s2_texel[4];
  logic       [FracW:0] s2_fx;
  logic       [FracW:0] s2_fy;
  logic       [FracW:0] s2_gx;
  logic       [FracW:0] s2_gy;
  flow_word_t           s2_w;

  always_ff @(posedge clk_i) begin
    if (stage_valid[0]) begin
      s2_texel[0] <= texel(bank_rdata[{s1_row_a, s1_xa[4]}], s1_xa[3:0], s1_wide);
      s2_texel[1] <= texel(bank_rdata[{s1_row_a, s1_xb[4]}], s1_xb[3:0], s1_wide);
      s2_texel[2] <= texel(bank_rdata[{s1_row_b, s1_xa[4]}], s1_xa[3:0], s1_wide);
      s2_texel[3] <= texel(bank_rdata[{s1_row_b, s1_xb[4]}], s1_xb[3:0], s1_wide);
      s2_fx       <= {1'b0, s1_fx};
      s2_fy       <= {1'b0, s1_fy};
      s2_gx       <= (FracW + 1)'(128) - {1'b0, s1_fx};
      s2_gy       <= (FracW + 1)'(128) - {1'b0, s1_fy};
      s2_w        <= s1_w;
    end
  end

  // Stage 3: weights
  sample_t                  s3_texel [4];
  logic       [WeightW-1:0] s3_weight[4];
  flow_word_t               s3_w;

  always_ff @(posedge clk_i) begin
    if (stage_valid[1]) begin
      s3_texel     <= s2_texel;
      s3_weight[0] <= s2_gx * s2_gy;
      s3_weight[1] <= s2_fx * s2_gy;
      s3_weight[2] <= s2_gx * s2_fy;
      s3_weight[3] <= s2_fx * s2_fy;
      s3_w         <= s2_w;
    end
  end

  // Stage 4: weighted texels
  logic       [ProductW-1:0] s4_product[4];
  flow_word_t                s4_w;

  always_ff @(posedge clk_i) begin
    if (stage_valid[2]) begin
      for (int tap = 0; tap < 4; tap++) begin
        s4_product[tap] <= s3_weight[tap] * s3_texel[tap];
      end
      s4_w <= s3_w;
    end
  end

  // Stage 5: row sums
  logic       [SumOutW-1:0] s5_sum_a;
  logic       [SumOutW-1:0] s5_sum_b;
  flow_word_t               s5_w;

  always_ff @(posedge clk_i) begin
    if (stage_valid[3]) begin
      s5_sum_a <= SumOutW'(s4_product[0]) + SumOutW'(s4_product[1]);
      s5_sum_b <= SumOutW'(s4_product[2]) + SumOutW'(s4_product[3]);
      s5_w     <= s4_w;
    end
  end

  // J = (P + 8192) >> 14
  logic         [SumOutW:0] total;
  warp_sample_t             result;

  assign total      = (SumOutW + 1)'(s5_sum_a) + (SumOutW + 1)'(s5_sum_b) + (SumOutW + 1)'(8192);
  assign result.i2w = I2wW'(total >> 14);
  assign result.w   = s5_w;

  // ---------------------------------------------------------------------------
  // Result FIFO and output buffer
  // ---------------------------------------------------------------------------
  // Retire is held back while results in flight would not fit, so the
  // pipeline above never stalls.
  logic         result_valid;
  logic         result_ready;
  warp_sample_t result_head;

  sgof_fifo #(
      .Width($bits(warp_sample_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (stage_valid[PipeDepth-1]),
      .in_ready_o (),
      .in_data_i  (result),
      .out_valid_o(result_valid),
      .out_ready_i(result_ready),
      .out_data_o (result_head),
      .count_o    (out_count)
  );

  sgof_skid #(
      .Width($bits(warp_sample_t))
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .enable_i   (1'b1),
      .in_valid_i (result_valid),
      .in_ready_o (result_ready),
      .in_data_i  (result_head),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_sample_o)
  );

endmodule
