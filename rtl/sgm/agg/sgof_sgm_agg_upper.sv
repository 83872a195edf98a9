// =============================================================================
// sgof_sgm_agg_upper.sv : one upper path with path RAM and skew buffer
// =============================================================================

// Row A reads q from the path RAM, which holds the B row above, and writes
// its own terms to the skew buffer. Row B reads q from the skew buffer and
// writes the path RAM. Both take q one group ahead, so the window holds the
// group of the slot, the group before it and the next group's read data.
module sgof_sgm_agg_upper
  import sgof_pkg::DimW;
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter int unsigned MaxWidth = SgmDefaultMaxWidth,
    parameter int unsigned MaxDisp  = SgmDefaultMaxDisp,
    parameter int          Offset   = 0                    // x of q minus x of p
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Slot at the input of the aggregator, a clock before StageIn
    input logic                   read_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input sgm_slot_t              read_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [PixelW-1:0] read_pixel_i,

    input logic      [Stages:1]             valid_i,
    input sgm_slot_t [Stages:1]             slot_i,
    input logic      [Stages:1][PixelW-1:0] pixel_i,  // pixel number in the skew buffer

    input cost_vec_t             cost_i,        // StageTerm
    input path_vec_t             cost_p1_i,     // StageTerm
    input path_vec_t             cost_p2_i,     // StagePath
    input logic      [PathW-1:0] cost_p2_min_i, // StageMin

    output path_vec_t path_o  // StageWord
);

  localparam int unsigned MaxGroups = MaxDisp / Lanes;
  localparam int unsigned LineDepth = MaxWidth * MaxGroups;
  localparam int unsigned LineAddrW = $clog2(LineDepth);
  localparam int unsigned SkewDepth = SkewPixels * MaxGroups;
  localparam int unsigned SkewAddrW = $clog2(SkewDepth);
  localparam int unsigned StageDepth = 2 * MaxGroups - 1;
  localparam logic [DimW-1:0] OffsetX = DimW'(Offset);
  localparam logic [PixelW-1:0] OffsetPixel = PixelW'(Offset);

  function automatic logic [LineAddrW-1:0] line_addr(input logic [DimW-1:0] x,
                                                     input logic [GroupW-1:0] group);
    return LineAddrW'(32'(x) * MaxGroups + 32'(group));
  endfunction

  function automatic logic [SkewAddrW-1:0] skew_addr(input logic [PixelW-1:0] pixel,
                                                     input logic [GroupW-1:0] group);
    return SkewAddrW'(32'(pixel) * MaxGroups + 32'(group));
  endfunction

  function automatic logic q_in_frame(input logic [DimW-1:0] x, input logic last_col);
    if (Offset < 0) begin
      return x != '0;
    end else if (Offset > 0) begin
      return !last_col;
    end
    return 1'b1;
  endfunction

  // Each stage looks at a few fields of the tag
  /* verilator lint_off UNUSEDSIGNAL */
  sgm_slot_t slot_term;
  sgm_slot_t slot_word;
  sgm_slot_t slot_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot_term = slot_i[StageTerm];
  assign slot_word = slot_i[StageWord];
  assign slot_out  = slot_i[Stages];

  // ---------------------------------------------------------------------------
  // Reads of q
  // ---------------------------------------------------------------------------
  // Requested a clock early, so that the ports can register the RAM access
  logic                 q_inside;
  logic                 line_read;
  logic [LineAddrW-1:0] line_read_addr;
  logic                 skew_read;
  logic [SkewAddrW-1:0] skew_read_addr;

  assign q_inside = q_in_frame(read_slot_i.x, read_slot_i.last_col);
  assign line_read = read_valid_i && !read_slot_i.row_b && !read_slot_i.top_row && q_inside;
  assign skew_read = read_valid_i && read_slot_i.row_b && q_inside;
  assign line_read_addr = line_addr(read_slot_i.x + OffsetX, read_slot_i.group);
  assign skew_read_addr = skew_addr(read_pixel_i + OffsetPixel, read_slot_i.group);

  // ---------------------------------------------------------------------------
  // Window of q
  // ---------------------------------------------------------------------------
  path_word_t             line_rdata;
  path_word_t             skew_rdata;
  path_word_t             word_q;
  path_vec_t              terms_q;
  logic       [PathW-1:0] below_q;
  logic       [PathW-1:0] pixel_min_q;
  logic       [PathW-1:0] minimum_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[StageRam]) begin
      word_q <= slot_i[StageRam].row_b ? skew_rdata : line_rdata;
    end
    if (valid_i[StageWindow]) begin
      terms_q <= word_q.terms;
      below_q <= terms_q[Lanes-1];
      if (slot_i[StageWindow].first) begin
        pixel_min_q <= word_q.minimum;
      end
    end
    if (valid_i[StageTerm]) begin
      minimum_q <= pixel_min_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Recurrence
  // ---------------------------------------------------------------------------
  logic [PathW-1:0] minimum;

  sgof_sgm_agg_lane u_lane (
      .clk_i        (clk_i),
      .valid_i      (valid_i),
      .slot_i       (slot_i),
      .outside_i    (slot_term.top_row || !q_in_frame(slot_term.x, slot_term.last_col)),
      .cost_i       (cost_i),
      .cost_p1_i    (cost_p1_i),
      .terms_i      (terms_q),
      .below_i      (below_q),
      .above_i      (word_q.terms[0]),
      .cost_p2_i    (cost_p2_i),
      .minimum_i    (minimum_q),
      .cost_p2_min_i(cost_p2_min_i),
      .path_now_o   (),
      .path_o       (path_o),
      .minimum_now_o(),
      .minimum_o    (minimum)
  );

  // ---------------------------------------------------------------------------
  // Words of p
  // ---------------------------------------------------------------------------
  // Group 0 carries the pixel minimum, so its terms wait for the last group.
  // Row B's group 0 and row A's next words can be pushed in one clock.
  path_vec_t                  first_terms_q  [2];
  logic                       line_word;
  logic                       line_first;
  logic                       line_push;
  logic       [LineAddrW-1:0] line_push_addr;
  path_word_t                 line_push_data;
  logic                       skew_word;
  logic                       skew_first;
  logic                       skew_push;
  logic       [SkewAddrW-1:0] skew_push_addr;
  path_word_t                 skew_push_data;

  always_ff @(posedge clk_i) begin
    if (valid_i[StageWord] && slot_word.first) begin
      first_terms_q[slot_word.row_b] <= path_o;
    end
  end

  assign line_word = valid_i[StageWord] && !slot_word.first && slot_word.row_b;
  assign line_first = valid_i[Stages] && slot_out.last && slot_out.row_b;
  assign skew_word = valid_i[StageWord] && !slot_word.first && !slot_word.row_b;
  assign skew_first = valid_i[Stages] && slot_out.last && !slot_out.row_b;

  assign line_push = line_word || line_first;
  assign line_push_addr = line_first ? line_addr(slot_out.x, '0) : line_addr(slot_word.x, slot_word.group);
  assign line_push_data = line_first ?
      '{minimum: minimum, terms: first_terms_q[1]} :
      '{minimum: '0, terms: path_o};

  assign skew_push = skew_word || skew_first;
  assign skew_push_addr = skew_first ? skew_addr(
      pixel_i[Stages], '0
  ) : skew_addr(
      pixel_i[StageWord], slot_word.group
  );
  assign skew_push_data = skew_first ?
      '{minimum: minimum, terms: first_terms_q[0]} :
      '{minimum: '0, terms: path_o};

  // ---------------------------------------------------------------------------
  // Path RAM and skew buffer
  // ---------------------------------------------------------------------------
  sgof_sgm_agg_port #(
      .Depth     (LineDepth),
      .StageDepth(StageDepth)
  ) u_line (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .read_i     (line_read),
      .read_addr_i(line_read_addr),
      .rdata_o    (line_rdata),
      .push_i     (line_push),
      .push_addr_i(line_push_addr),
      .push_data_i(line_push_data)
  );

  sgof_sgm_agg_port #(
      .Depth     (SkewDepth),
      .StageDepth(StageDepth)
  ) u_skew (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .read_i     (skew_read),
      .read_addr_i(skew_read_addr),
      .rdata_o    (skew_rdata),
      .push_i     (skew_push),
      .push_addr_i(skew_push_addr),
      .push_data_i(skew_push_data)
  );

endmodule
