// =============================================================================
// sgof_warp_up.sv : coarse flow row buffer and 2x upsampler
// =============================================================================

module sgof_warp_up
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = DefaultMaxWidth
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      flush_i,
    input  logic                      open_i,
    input  logic                      active_i,
    input  logic                      has_coarse_i,
    input  logic      [     DimW-1:0] width_last_i,
    input  logic      [     DimW-1:0] height_last_i,
    input  logic      [     DimW-1:0] coarse_width_last_i,
    input  logic      [     DimW-1:0] coarse_height_last_i,
    input  logic                      coarse_valid_i,
    output logic                      coarse_ready_o,
    input  logic      [FlowWordW-1:0] coarse_data_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output warp_pix_t                 out_pix_o
);

  localparam int unsigned CoarseMax = (MAX_WIDTH + 1) / 2;
  localparam int unsigned PairDepth = (CoarseMax + 1) / 2;
  localparam int unsigned PairAddrW = $clog2(PairDepth);
  localparam int unsigned PairWordW = 2 * FlowWordW;
  localparam int unsigned PairFifoDepth = 4;
  localparam int unsigned PairCountW = $clog2(PairFifoDepth + 1);

  typedef struct packed {
    logic signed [ColSumW-1:0] hi_v;
    logic signed [ColSumW-1:0] hi_u;
    logic signed [ColSumW-1:0] lo_v;
    logic signed [ColSumW-1:0] lo_u;
  } col_pair_t;

  // ---------------------------------------------------------------------------
  // Coarse input buffer
  // ---------------------------------------------------------------------------
  // The buffer is cleared by a flush only. A pass start finds it empty,
  // because a first pass takes every coarse vector of its command.
  logic                 in_valid;
  logic [FlowWordW-1:0] in_data;
  logic                 wr_ready;

  sgof_skid #(
      .Width(FlowWordW)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .enable_i   (open_i),
      .in_valid_i (coarse_valid_i),
      .in_ready_o (coarse_ready_o),
      .in_data_i  (coarse_data_i),
      .out_valid_o(in_valid),
      .out_ready_i(wr_ready),
      .out_data_o (in_data)
  );

  // ---------------------------------------------------------------------------
  // Coarse row writer
  // ---------------------------------------------------------------------------
  logic [     DimW-1:0] wr_col;
  logic [     DimW-1:0] wr_row;  // coarse rows complete
  logic [FlowWordW-1:0] pair_low;
  logic [       DimW:0] rd_row;  // fine row being read
  logic                 wr_done;
  logic                 wr_room;
  logic                 wr_accept;
  logic                 wr_last_col;
  logic                 wr_word;
  logic [PairWordW-1:0] wr_data;
  logic [PairAddrW-1:0] wr_addr;

  // Coarse row k overwrites row k-2, whose last reader is fine row 2k-3.
  assign wr_done     = (wr_row > coarse_height_last_i);
  assign wr_room     = (wr_row < DimW'(2)) || (({1'b0, rd_row} + (DimW + 2)'(2)) >= {1'b0, wr_row, 1'b0});
  assign wr_ready    = active_i && has_coarse_i && !wr_done && wr_room;
  assign wr_accept   = in_valid && wr_ready;
  assign wr_last_col = (wr_col == coarse_width_last_i);
  assign wr_word     = wr_accept && (wr_col[0] || wr_last_col);
  assign wr_data     = wr_col[0] ? {in_data, pair_low} : {FlowWordW'(0), in_data};
  assign wr_addr     = PairAddrW'(wr_col >> 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      wr_col <= '0;
      wr_row <= '0;
    end else if (wr_accept) begin
      if (wr_last_col) begin
        wr_col <= '0;
        wr_row <= wr_row + DimW'(1);
      end else begin
        wr_col <= wr_col + DimW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_accept && !wr_col[0]) begin
      pair_low <= in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Row buffer reader
  // ---------------------------------------------------------------------------
  logic [ PairAddrW-1:0] rd_pair;
  logic [      DimW-1:0] rd_y0;
  logic [      DimW-1:0] rd_y1;
  logic                  rd_two;
  logic                  rd_done;
  logic                  rd_space;
  logic                  rd_issue;
  logic                  rd_last_pair;
  logic                  rd_pending;
  logic                  rd_pending_two;
  logic                  rd_pending_slot;
  logic [PairCountW-1:0] pair_count;

  assign rd_done = (rd_row > {1'b0, height_last_i});
  assign rd_y0 = DimW'(rd_row >> 1);
  assign rd_two = rd_row[0] && (rd_y0 != coarse_height_last_i);
  assign rd_y1 = rd_y0 + DimW'(rd_two);
  assign rd_space = ({1'b0, pair_count} + (PairCountW + 1)'(rd_pending)) < (PairCountW + 1)'(PairFifoDepth);
  assign rd_issue = active_i && has_coarse_i && !rd_done && (wr_row > rd_y1) && rd_space;
  assign rd_last_pair = (rd_pair == PairAddrW'(coarse_width_last_i >> 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      rd_row     <= '0;
      rd_pair    <= '0;
      rd_pending <= 1'b0;
    end else begin
      rd_pending <= rd_issue;
      if (rd_issue) begin
        if (rd_last_pair) begin
          rd_pair <= '0;
          rd_row  <= rd_row + (DimW + 1)'(1);
        end else begin
          rd_pair <= rd_pair + PairAddrW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_pending_two  <= rd_two;
      rd_pending_slot <= rd_y0[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Row RAMs, one per coarse row parity
  // ---------------------------------------------------------------------------
  // The writer fills one parity while the reader uses only the other, so the
  // single ports never meet.
  logic [PairWordW-1:0] ram_rdata[2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_row
    logic ram_we;
    logic ram_re;

    assign ram_we = wr_word && (wr_row[0] == 1'(slot));
    assign ram_re = rd_issue && ((rd_y0[0] == 1'(slot)) || (rd_two && (rd_y1[0] == 1'(slot))));

    sgof_ram_sp #(
        .Depth(PairDepth),
        .Width(PairWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_we || ram_re),
        .we_i   (ram_we),
        .addr_i (ram_we ? wr_addr : rd_pair),
        .wdata_i(wr_data),
        .rdata_o(ram_rdata[slot])
    );
  end

  // ---------------------------------------------------------------------------
  // Column sums of the two rows
  // ---------------------------------------------------------------------------
  logic      [PairWordW-1:0] row_first;
  logic      [PairWordW-1:0] row_second;
  col_pair_t                 pair_in;
  col_pair_t                 pair_head;
  logic                      pair_valid;
  logic                      pair_pop;

  assign row_first = ram_rdata[rd_pending_slot];
  assign row_second = rd_pending_two ? ram_rdata[!rd_pending_slot] : row_first;

  assign pair_in.lo_u = ColSumW'($signed(row_first[15:0])) + ColSumW'($signed(row_second[15:0]));
  assign pair_in.lo_v = ColSumW'($signed(row_first[31:16])) + ColSumW'($signed(row_second[31:16]));
  assign pair_in.hi_u = ColSumW'($signed(row_first[47:32])) + ColSumW'($signed(row_second[47:32]));
  assign pair_in.hi_v = ColSumW'($signed(row_first[63:48])) + ColSumW'($signed(row_second[63:48]));

  sgof_fifo #(
      .Width($bits(col_pair_t)),
      .Depth(PairFifoDepth)
  ) u_pair_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (rd_pending),
      .in_ready_o (),
      .in_data_i  (pair_in),
      .out_valid_o(pair_valid),
      .out_ready_i(pair_pop),
      .out_data_o (pair_head),
      .count_o    (pair_count)
  );

  // ---------------------------------------------------------------------------
  // Fine pixel generator
  // ---------------------------------------------------------------------------
  // Even x uses column x/2 twice, odd x adds column x/2 (held in prev) to the
  // next one at the head, which the following even x then consumes.
  logic        [   DimW-1:0] gen_x;
  logic        [   DimW-1:0] gen_y;
  logic                      gen_done;
  logic                      gen_fire;
  logic                      gen_last_x;
  logic        [   DimW-1:0] head_col;
  logic                      head_in_row;
  logic                      need_head;
  logic signed [ColSumW-1:0] head_u;
  logic signed [ColSumW-1:0] head_v;
  logic signed [ColSumW-1:0] prev_u;
  logic signed [ColSumW-1:0] prev_v;
  logic signed [   SumW-1:0] sum_u;
  logic signed [   SumW-1:0] sum_v;
  logic                      fifo_room;
  warp_pix_t                 pix;

  assign head_col = DimW'((gen_x + DimW'(1)) >> 1);
  assign head_in_row = (head_col <= coarse_width_last_i);
  assign need_head = has_coarse_i && (!gen_x[0] || head_in_row);
  assign head_u = head_col[0] ? pair_head.hi_u : pair_head.lo_u;
  assign head_v = head_col[0] ? pair_head.hi_v : pair_head.lo_v;
  assign gen_last_x = (gen_x == width_last_i);
  assign gen_fire = active_i && !gen_done && fifo_room && (!need_head || pair_valid);
  assign pair_pop    = gen_fire && has_coarse_i && !gen_x[0]
                    && (head_col[0] || (head_col == coarse_width_last_i));

  always_comb begin
    if (!has_coarse_i) begin
      sum_u = '0;
      sum_v = '0;
    end else if (!gen_x[0]) begin
      sum_u = SumW'(head_u) + SumW'(head_u);
      sum_v = SumW'(head_v) + SumW'(head_v);
    end else if (head_in_row) begin
      sum_u = SumW'(prev_u) + SumW'(head_u);
      sum_v = SumW'(prev_v) + SumW'(head_v);
    end else begin
      sum_u = SumW'(prev_u) + SumW'(prev_u);
      sum_v = SumW'(prev_v) + SumW'(prev_v);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_fire && has_coarse_i && !gen_x[0]) begin
      prev_u <= head_u;
      prev_v <= head_v;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      gen_x    <= '0;
      gen_y    <= '0;
      gen_done <= 1'b0;
    end else if (gen_fire) begin
      if (gen_last_x) begin
        gen_x    <= '0;
        gen_y    <= gen_y + DimW'(1);
        gen_done <= (gen_y == height_last_i);
      end else begin
        gen_x <= gen_x + DimW'(1);
      end
    end
  end

  assign pix.x     = gen_x;
  assign pix.y     = gen_y;
  assign pix.sum_u = sum_u;
  assign pix.sum_v = sum_v;

  sgof_fifo #(
      .Width($bits(warp_pix_t)),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (gen_fire),
      .in_ready_o (fifo_room),
      .in_data_i  (pix),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_pix_o),
      .count_o    ()
  );

endmodule
