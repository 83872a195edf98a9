// =============================================================================
// sgof_sgm_census_lines.sv : line buffer ring of one input frame
// =============================================================================

module sgof_sgm_census_lines
  import sgof_pkg::*;
#(
    parameter  int unsigned MaxWidth = 1280,
    parameter  int unsigned Rows     = 10,
    localparam int unsigned WordPix  = 16,
    localparam int unsigned SelectW  = $clog2(WordPix),
    localparam int unsigned Blocks   = (MaxWidth + WordPix - 1) / WordPix,
    localparam int unsigned BlockW   = (Blocks > 1) ? $clog2(Blocks) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic flush_i,

    input logic [DimW-1:0] last_col_i,
    input logic [DimW-1:0] last_row_i,
    input logic [  DimW:0] write_limit_i,

    sgof_stream_if.dst in,

    output logic [DimW:0] rows_done_o,

    input  logic [   Rows-1:0]           read_i,
    input  logic [ BlockW-1:0]           read_block_i,
    input  logic                         select_i,
    input  logic [   Rows-1:0]           select_rows_i,
    input  logic [SelectW-1:0]           select_lane_i,
    output logic [   Rows-1:0][PixW-1:0] pixel_o
);

  localparam int unsigned SlotW = $clog2(Rows);
  localparam int unsigned WordW = WordPix * PixW;

  typedef logic [WordPix-1:0][PixW-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Row writer
  // ---------------------------------------------------------------------------
  logic               running;
  logic  [  DimW-1:0] col;
  logic  [  DimW-1:0] row;
  logic  [ SlotW-1:0] slot;
  logic               accept;
  logic               row_end;
  word_t              word_q;
  logic               write_q;
  logic               write_row_end_q;
  logic  [ SlotW-1:0] write_slot_q;
  logic  [BlockW-1:0] write_block_q;
  logic  [    DimW:0] rows_done;

  assign in.ready    = running && ({1'b0, row} < write_limit_i);
  assign accept      = in.valid && in.ready;
  assign row_end     = (col == last_col_i);
  assign rows_done_o = rows_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      running <= 1'b0;
      col     <= '0;
      row     <= '0;
      slot    <= '0;
    end else if (start_i) begin
      running <= 1'b1;
      col     <= '0;
      row     <= '0;
      slot    <= '0;
    end else if (accept) begin
      col <= row_end ? '0 : col + DimW'(1);
      if (row_end) begin
        row     <= row + DimW'(1);
        slot    <= (slot == SlotW'(Rows - 1)) ? '0 : slot + SlotW'(1);
        running <= (row != last_row_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      word_q[col[SelectW-1:0]] <= in.data[PixW-1:0];
      write_slot_q             <= slot;
      write_block_q            <= BlockW'(col >> SelectW);
      write_row_end_q          <= row_end;
    end
  end

  // A word is written the clock after its last byte, from word_q
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      write_q   <= 1'b0;
      rows_done <= '0;
    end else begin
      write_q   <= accept && (row_end || (col[SelectW-1:0] == SelectW'(WordPix - 1)));
      rows_done <= rows_done + (DimW + 1)'(write_q && write_row_end_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Row RAMs and pixel select
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < Rows; index++) begin : g_row
    logic               write;
    logic               enable;
    logic  [BlockW-1:0] addr;
    word_t              rdata;

    assign write  = write_q && (write_slot_q == SlotW'(index));
    assign enable = write || read_i[index];
    assign addr   = write ? write_block_q : read_block_i;

    sgof_ram_sp #(
        .Depth(Blocks),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (enable),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(word_q),
        .rdata_o(rdata)
    );

    always_ff @(posedge clk_i) begin
      if (select_i && select_rows_i[index]) begin
        pixel_o[index] <= rdata[select_lane_i];
      end
    end
  end

endmodule
