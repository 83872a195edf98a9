// =============================================================================
// sgof_warp_cache_prop.sv : formal check of the read cache rule
// =============================================================================

// The shadow count of a set is the number of queued requests that read it
// from the cache, taken from the push and retire events. All of them read one
// row, the shadow row.
module sgof_warp_cache_prop
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH = 128,
    parameter  int unsigned LAT_DEPTH = 2,
    localparam int unsigned NumLines  = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64,
    localparam int unsigned LineIdxW  = (NumLines > 1) ? $clog2(NumLines) : 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        clear_i,
    input logic                        req_push,
    input warp_req_t                   req,
    input logic         [    DimW-1:0] req_row     [Lines],
    input logic                        retire,
    input warp_retire_t                retire_lines,
    input logic                        fill_push,
    input fill_entry_t                 fill_entry,
    input logic                        write_valid,
    input logic                        write_side,
    input logic         [   SlotW-1:0] write_slot,
    input logic         [LineIdxW-1:0] write_col,
    input logic         [ RowTagW-1:0] write_row,
    input logic                        tag_valid   [Slots][NumLines],
    input logic         [ RowTagW-1:0] tag_row     [Slots][NumLines]
);

  localparam int unsigned CountW = $clog2(LAT_DEPTH + 2);

  // ---------------------------------------------------------------------------
  // Sets of the pushed and the retired request
  // ---------------------------------------------------------------------------
  logic [   SlotW-1:0] push_slot  [Lines];
  logic [LineIdxW-1:0] push_col   [Lines];
  logic [ RowTagW-1:0] push_row   [Lines];
  logic [   SlotW-1:0] retire_slot[Lines];
  logic [LineIdxW-1:0] retire_col [Lines];
  logic                line_fill;
  logic [   SlotW-1:0] fill_slot;
  logic [LineIdxW-1:0] fill_col;

  for (genvar line = 0; line < Lines; line++) begin : g_line
    assign push_slot[line] = (line < 2) ? req.ya_slot : req.yb_slot;
    assign push_col[line] = LineIdxW'(((line % 2) == 0 ? req.xa : req.xb) >> LineShift);
    assign push_row[line] = req_row[line][DimW-1:SlotW];
    assign retire_slot[line] = (line < 2) ? retire_lines.ya_slot : retire_lines.yb_slot;
    assign retire_col[line] = LineIdxW'((line % 2) == 0 ? retire_lines.col_a : retire_lines.col_b);
  end

  assign line_fill = fill_push && !fill_entry.side;
  assign fill_slot = fill_entry.row[SlotW-1:0];
  assign fill_col  = LineIdxW'(fill_entry.word >> 2);

  // ---------------------------------------------------------------------------
  // Shadow counts and rules per set
  // ---------------------------------------------------------------------------
  logic [ CountW-1:0] count[Slots][NumLines];
  logic [RowTagW-1:0] row  [Slots][NumLines];

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    for (genvar col = 0; col < NumLines; col++) begin : g_col
      logic [ CountW-1:0] gain;
      logic [ CountW-1:0] lose;
      logic [RowTagW-1:0] gain_row;
      logic               this_fill;
      logic               this_write;
      logic               was_valid;
      logic [RowTagW-1:0] was_row;
      logic [ CountW-1:0] was_count;
      logic               was_clear;
      logic               replaced;

      always_comb begin
        gain     = '0;
        lose     = '0;
        gain_row = row[slot][col];
        for (int line = 0; line < Lines; line++) begin
          if (req_push && req.cached[line] && (push_slot[line] == SlotW'(slot))
              && (push_col[line] == LineIdxW'(col))) begin
            gain     = gain + CountW'(1);
            gain_row = push_row[line];
          end
          if (retire && retire_lines.cached[line] && (retire_slot[line] == SlotW'(slot))
              && (retire_col[line] == LineIdxW'(col))) begin
            lose = lose + CountW'(1);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni || clear_i) begin
          count[slot][col] <= '0;
        end else begin
          count[slot][col] <= count[slot][col] + gain - lose;
        end
        if (gain != '0) begin
          row[slot][col] <= gain_row;
        end
      end

      // Tag state one cycle back
      always_ff @(posedge clk_i) begin
        was_valid <= tag_valid[slot][col];
        was_row   <= tag_row[slot][col];
        was_count <= count[slot][col];
        was_clear <= !rst_ni || clear_i;
      end

      assign this_fill = line_fill && (fill_slot == SlotW'(slot)) && (fill_col == LineIdxW'(col));
      assign this_write = write_valid && !write_side && (write_slot == SlotW'(slot))
                       && (write_col == LineIdxW'(col));
      assign replaced = !was_clear && tag_valid[slot][col] && (!was_valid || (tag_row[slot][col] != was_row));

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          // A line fill and a tag change find no queued reader of the old line
          assert (!this_fill || (count[slot][col] == '0));
          assert (!replaced || (was_count == '0));

          // A fill beat into the cache finds queued readers of its own row only
          assert (!this_write || (count[slot][col] == '0) || (row[slot][col] == write_row));

          // Readers of a set all read its one row
          assert ((gain == '0) || (count[slot][col] == '0) || (row[slot][col] == gain_row));
          assert (32'(gain) <= 1);
          assert (32'(lose) <= 32'(count[slot][col]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replacement and side fill reached
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (line_fill && tag_valid[fill_slot][fill_col]
             && (tag_row[fill_slot][fill_col] != fill_entry.row[DimW-1:SlotW]));
      cover (fill_push && fill_entry.side);
    end
  end

endmodule
