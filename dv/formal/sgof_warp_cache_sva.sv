// =============================================================================
// sgof_warp_cache_sva.sv : read cache rule as simulation assertions
// =============================================================================

// The shadow count of a set is the number of queued requests that read it
// from the cache, taken from the push and retire events. All of them read one
// row, the shadow row. Cache writes are matched to the issued fills in order.
module sgof_warp_cache_sva
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH = DefaultMaxWidth,
    localparam int unsigned NumLines  = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64,
    localparam int unsigned LineIdxW  = (NumLines > 1) ? $clog2(NumLines) : 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       clear_i,
    input logic                       req_push,
    input warp_req_t                  req,
    input logic         [   DimW-1:0] req_row     [Lines],
    input logic                       retire,
    input warp_retire_t               retire_lines,
    input logic                       fill_push,
    input fill_entry_t                fill_entry,
    input logic                       bank_we,
    input logic                       bank_side,
    input logic                       bank_last,
    input logic                       tag_valid   [Slots][NumLines],
    input logic         [RowTagW-1:0] tag_row     [Slots][NumLines]
);

  localparam int unsigned RingDepth = 256;

  // ---------------------------------------------------------------------------
  // Shadow counts
  // ---------------------------------------------------------------------------
  int unsigned               count   [Slots][NumLines];
  logic        [RowTagW-1:0] row     [Slots][NumLines];
  int unsigned               gain    [Slots][NumLines];
  int unsigned               lose    [Slots][NumLines];
  logic        [RowTagW-1:0] gain_row[Slots][NumLines];

  always_comb begin
    gain     = '{default: 0};
    lose     = '{default: 0};
    gain_row = row;
    for (int line = 0; line < int'(Lines); line++) begin
      int unsigned slot;
      int unsigned col;
      if (req_push && req.cached[line]) begin
        slot = (line < 2) ? req.ya_slot : req.yb_slot;
        col  = int'(LineIdxW'(((line % 2) == 0 ? req.xa : req.xb) >> LineShift));
        gain[slot][col]++;
        gain_row[slot][col] = req_row[line][DimW-1:SlotW];
      end
      if (retire && retire_lines.cached[line]) begin
        slot = (line < 2) ? retire_lines.ya_slot : retire_lines.yb_slot;
        col  = int'(LineIdxW'((line % 2) == 0 ? retire_lines.col_a : retire_lines.col_b));
        lose[slot][col]++;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      count <= '{default: 0};
    end else begin
      for (int slot = 0; slot < int'(Slots); slot++) begin
        for (int col = 0; col < int'(NumLines); col++) begin
          count[slot][col] <= count[slot][col] + gain[slot][col] - lose[slot][col];
        end
      end
    end
    row <= gain_row;
  end

  // ---------------------------------------------------------------------------
  // Issued fills in write order
  // ---------------------------------------------------------------------------
  logic                      ring_side   [RingDepth];
  logic        [  SlotW-1:0] ring_slot   [RingDepth];
  int unsigned               ring_col    [RingDepth];
  logic        [RowTagW-1:0] ring_row    [RingDepth];
  int unsigned               fill_head;
  int unsigned               fill_tail;
  logic                      cache_write;
  logic        [  SlotW-1:0] write_slot;
  int unsigned               write_col;
  logic        [RowTagW-1:0] write_row;

  assign cache_write = bank_we && !bank_side;
  assign write_slot  = ring_slot[fill_head%RingDepth];
  assign write_col   = ring_col[fill_head%RingDepth];
  assign write_row   = ring_row[fill_head%RingDepth];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      fill_head <= 0;
      fill_tail <= 0;
    end else begin
      if (fill_push) begin
        ring_side[fill_tail%RingDepth] <= fill_entry.side;
        ring_slot[fill_tail%RingDepth] <= fill_entry.row[SlotW-1:0];
        ring_col[fill_tail%RingDepth]  <= int'(LineIdxW'(fill_entry.word >> 2));
        ring_row[fill_tail%RingDepth]  <= fill_entry.row[DimW-1:SlotW];
        fill_tail                      <= fill_tail + 1;
      end
      if (bank_we && bank_last) begin
        fill_head <= fill_head + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic        [SlotW-1:0] fill_slot;
  int unsigned             fill_col;

  assign fill_slot = fill_entry.row[SlotW-1:0];
  assign fill_col  = int'(LineIdxW'(fill_entry.word >> 2));

  a_line_fill_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      fill_push && !fill_entry.side |-> count[fill_slot][fill_col] == 0);

  a_cache_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      bank_we |-> fill_head != fill_tail && ring_side[fill_head%RingDepth] == bank_side);

  a_cache_write_own_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      cache_write |-> count[write_slot][write_col] == 0 || row[write_slot][write_col] == write_row);

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    for (genvar col = 0; col < NumLines; col++) begin : g_col
      logic                      was_valid;
      logic        [RowTagW-1:0] was_row;
      int unsigned               was_count;
      logic                      was_clear;
      logic                      replaced;

      // Tag state one cycle back
      always_ff @(posedge clk_i) begin
        was_valid <= tag_valid[slot][col];
        was_row   <= tag_row[slot][col];
        was_count <= count[slot][col];
        was_clear <= !rst_ni || clear_i;
      end

      assign replaced = !was_clear && tag_valid[slot][col] && (!was_valid || tag_row[slot][col] != was_row);

      a_tag_replace_unread :
      assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) replaced |-> was_count == 0);

      a_reader_one_row :
      assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
          gain[slot][col] != 0 |-> gain[slot][col] == 1
                                   && (count[slot][col] == 0 || row[slot][col] == gain_row[slot][col]));

      a_reader_retires_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) lose[slot][col] <= count[slot][col]);
    end
  end

  // ---------------------------------------------------------------------------
  // Replacements and side fills seen
  // ---------------------------------------------------------------------------
  int unsigned replacements;
  int unsigned side_fills;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      replacements <= 0;
      side_fills   <= 0;
    end else if (fill_push) begin
      if (fill_entry.side) begin
        side_fills <= side_fills + 1;
      end else if (tag_valid[fill_slot][fill_col]
                   && (tag_row[fill_slot][fill_col] != fill_entry.row[DimW-1:SlotW])) begin
        replacements <= replacements + 1;
      end
    end
  end

  final begin
    $display("warp cache rule: %0d replacements, %0d side fills", replacements, side_fills);
    if (replacements == 0 || side_fills == 0) begin
      $error("warp cache rule: no replacement or no side fill was checked");
    end
  end

endmodule

bind sgof_warp sgof_warp_cache_sva #(
    .MAX_WIDTH(MAX_WIDTH)
) u_sgof_warp_cache_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear),
    .req_push    (req_push),
    .req         (req),
    .req_row     (u_tag.held_row),
    .retire      (retire),
    .retire_lines(retire_lines),
    .fill_push   (fill_push),
    .fill_entry  (fill_entry),
    .bank_we     (bank_we),
    .bank_side   (bank_side),
    .bank_last   (u_fill.bank_last),
    .tag_valid   (u_tag.tag_valid),
    .tag_row     (u_tag.tag_row)
);
