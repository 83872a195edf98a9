// =============================================================================
// sgof_sgm_agg_pkg.sv : aggregator pipeline stages and word formats
// =============================================================================

package sgof_sgm_agg_pkg;

  import sgof_sgm_pkg::*;

  // ---------------------------------------------------------------------------
  // Pipeline stages, counted from the input register
  // ---------------------------------------------------------------------------
  localparam int unsigned StageIn = 1;  // RAM read, requested at the input
  localparam int unsigned StageRam = 2;  // RAM read data
  localparam int unsigned StageWindow = 3;  // terms of q lined up
  localparam int unsigned StageTerm = 4;  // three-way minimum
  localparam int unsigned StagePath = 5;  // L formed
  localparam int unsigned StageWord = 6;  // L registered, words staged
  localparam int unsigned StageMin = 7;  // pixel minimum
  localparam int unsigned Stages = 8;  // sum registered
  localparam int unsigned Latency = Stages;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // A term is C + L(q) + P1 before the minimum over d, at most 350.
  localparam int unsigned TermW = PathW + 1;
  localparam logic [TermW-1:0] TermMax = '1;

  typedef logic [Lanes-1:0][TermW-1:0] term_vec_t;

  // Path RAM tiling. Every part of up to 2,048 words has its own access
  // registers. A slice of a quarter word (34 bits) is tiled from 256x34
  // macros, where the whole 136-bit word takes seventeen 512x8 macros a bank.
  localparam int unsigned PartWords = 2048;
  localparam int unsigned SliceW = 34;

  // Path RAM and skew buffer word, the minimum is written with group 0 only
  typedef struct packed {
    logic [PathW-1:0] minimum;
    path_vec_t        terms;
  } path_word_t;

  // A skew buffer entry of A pixel i is read by B pixels i-1 to i+1, up to K+1
  // steps after its write, so twice K pixels leave room for the staging delay.
  localparam int unsigned SkewPixels = 2 * Skew;
  localparam int unsigned PixelW = $clog2(SkewPixels);

endpackage
