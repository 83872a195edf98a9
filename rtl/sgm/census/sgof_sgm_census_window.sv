// =============================================================================
// sgof_sgm_census_window.sv : 8x7 pixel window and both row censuses
// =============================================================================

module sgof_sgm_census_window
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter  int unsigned Rows       = 10,
    localparam int unsigned Taps       = 2 * CensusRadius + 1,
    localparam int unsigned WindowRows = Taps + 1,
    localparam int unsigned SlotW      = $clog2(Rows)
) (
    input logic clk_i,

    input logic                       shift_i,
    input logic                       fill_i,
    input logic [ Rows-1:0][PixW-1:0] pixel_i,
    input logic [SlotW-1:0]           map_i  [WindowRows],

    input  logic    census_i,
    output census_t a_census_o,
    output census_t b_census_o
);

  typedef logic [Taps-1:0][PixW-1:0] taps_t;

  // ---------------------------------------------------------------------------
  // Census of one 7x7 window
  // ---------------------------------------------------------------------------
  function automatic census_t census_of(input taps_t taps[Taps]);
    census_t     bits;
    int unsigned bit_index;
    bits      = '0;
    bit_index = 0;
    for (int unsigned dy = 0; dy < Taps; dy++) begin
      for (int unsigned dx = 0; dx < Taps; dx++) begin
        if ((dy != CensusRadius) || (dx != CensusRadius)) begin
          bits[bit_index] = (taps[dy][dx] < taps[CensusRadius][CensusRadius]);
          bit_index++;
        end
      end
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Window shift, tap Taps-1 newest
  // ---------------------------------------------------------------------------
  // Window row o holds frame row 2p-3+o of pair p. Column 0 of a row fills
  // every tap with its first pixel, which is the left edge clamp.
  taps_t window[WindowRows];

  for (genvar offset = 0; offset < WindowRows; offset++) begin : g_offset
    logic [PixW-1:0] pixel;

    assign pixel = pixel_i[map_i[offset]];

    always_ff @(posedge clk_i) begin
      if (shift_i) begin
        for (int unsigned tap = 0; tap < Taps - 1; tap++) begin
          window[offset][tap] <= fill_i ? pixel : window[offset][tap+1];
        end
        window[offset][Taps-1] <= pixel;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row A from window rows 0 to 6, row B from 1 to 7
  // ---------------------------------------------------------------------------
  taps_t a_window[Taps];
  taps_t b_window[Taps];

  always_comb begin
    for (int unsigned dy = 0; dy < Taps; dy++) begin
      a_window[dy] = window[dy];
      b_window[dy] = window[dy+1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (census_i) begin
      a_census_o <= census_of(a_window);
      b_census_o <= census_of(b_window);
    end
  end

endmodule
