// =============================================================================
// sgof_iter_stage_inv.sv : stage tag invariants that make the proofs inductive
// =============================================================================

// Input beat j of a stage carries pixel j for j below W*H. Its tag is set when
// j is the watched pixel. A record tag is bit 0 of the record, a flow tag is
// bit 0 of u, with bit 0 of v holding its inverse. Each register and RAM word
// that can hold a beat across an input gap must hold the tags of the beats
// named below, counted from the stage's own input count. Beats outside the
// frame (pads, beats of an earlier pass) are left free.
module sgof_iter_stage_inv
  import sgof_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH  = 16,
    parameter  int unsigned NUM_STAGES = 2,
    parameter  int unsigned CountW     = 8,
    parameter  bit          RECORDS    = 1'b1,
    parameter  bit          FLOWS      = 1'b1,
    parameter  int unsigned Steps      = 17,
    parameter  int unsigned DrainBase  = 0,
    localparam int unsigned Depth      = MAX_WIDTH / 2,
    localparam int unsigned IndexW     = CountW + 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear,
    input logic open,
    input logic complete,
    input logic [7:0] quiet,

    input logic [CountW-1:0] width,
    input logic [CountW-1:0] pixels,
    input logic [CountW-1:0] watch,

    input logic                   in_valid,
    input flow_word_t             in_flow,
    input logic                   in_rec_tag,
    input logic       [ DimW-1:0] col_q,
    input logic       [   DimW:0] row_q,
    input logic                   odd_beat_q,
    input logic                   valid_b,
    input logic                   emit_b,
    input logic                   real_b,
    input logic                   left_b,
    input logic                   right_b,
    input logic                   top_b,
    input logic                   bottom_b,
    input flow_word_t             flow_b,
    input logic       [Steps-1:0] live_q,
    input logic       [  Steps:0] emit_q,
    input logic                   out_pad,

    // Row delay line
    input logic [$clog2(Depth)-1:0] rows_ptr_q,
    input logic                     rows_odd_q,
    input logic                     rows_pending_q,
    input logic [             31:0] rows_item_prev_q,
    input logic [            127:0] rows_word_q,
    input logic [            127:0] rows_rdata,
    input logic [             63:0] rows_prev_high_q,
    input logic [            127:0] rows_mem        [Depth],

    // Record delay line
    input logic [$clog2(Depth)-1:0] rec_ptr_q,
    input logic                     rec_odd_q,
    input logic                     rec_pending_q,
    input logic                     rec_item_prev_tag,
    input logic [              1:0] rec_word_tags,
    input logic [              1:0] rec_rdata_tags,
    input logic                     rec_prev_high_tag,
    input logic [              1:0] rec_mem_tags     [Depth],

    // Window and record pipeline
    input flow_word_t win_q      [    3][3],
    input logic       rec_tags   [Steps],
    input logic       out_rec_tag,

    output logic [CountW-1:0] beats_out,
    output logic [CountW-1:0] out_all,
    output logic [CountW-1:0] out_real,
    output logic [CountW-1:0] windows,
    output logic              empty
);

  typedef logic signed [IndexW-1:0] index_t;

  index_t beats;
  index_t shifted;
  index_t pairs;
  index_t reads;
  index_t captured;
  index_t last_even;
  index_t lead;
  index_t real_shifted;
  index_t emit_shifted;

  logic [CountW-1:0] beats_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      beats_q <= '0;
    end else begin
      beats_q <= beats_q + CountW'(in_valid);
    end
  end

  assign beats     = index_t'(beats_q);
  assign shifted   = beats - index_t'(valid_b);
  assign pairs     = beats >>> 1;
  assign reads     = (beats + index_t'(1)) >>> 1;
  assign captured  = reads - index_t'(rows_pending_q);
  assign last_even = (reads - index_t'(1)) <<< 1;
  assign lead      = index_t'(width) + index_t'(1);

  always_comb begin
    emit_shifted = shifted - lead;
    if (emit_shifted < 0) begin
      emit_shifted = '0;
    end
    real_shifted = shifted - lead;
    if (real_shifted < 0) begin
      real_shifted = '0;
    end
    if (real_shifted > index_t'(pixels)) begin
      real_shifted = index_t'(pixels);
    end
  end

  function automatic logic in_frame(index_t beat);
    return (beat >= 0) && (beat < index_t'(pixels));
  endfunction

  function automatic logic watched(index_t beat);
    return beat == index_t'(watch);
  endfunction

  function automatic logic flow_ok(index_t beat, logic [31:0] item);
    return !in_frame(beat) || ((item[0] == watched(beat)) && (item[16] == !watched(beat)));
  endfunction

  function automatic logic rec_ok(index_t beat, logic tag);
    return !in_frame(beat) || (tag == watched(beat));
  endfunction

  // ---------------------------------------------------------------------------
  // Position counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (32'(col_q) + 32'(row_q) * 32'(width) == 32'(beats_q));
      assert (col_q < DimW'(width));
      assert (odd_beat_q == beats_q[0]);
      assert (32'(beats_q) <= 32'(pixels) + 32'(NUM_STAGES) * (32'(width) + 32'd1));
    end
  end

  // ---------------------------------------------------------------------------
  // Beats in flight
  // ---------------------------------------------------------------------------
  // Every emitting beat moves one step a cycle, so the count of beats that
  // have left step k is the number of the beat now at step k. Emitting beats
  // are numbered from 0 in input order, and the first W*H of them are pixels.
  logic [CountW-1:0] passed_q[Steps+1];

  for (genvar step = 0; step <= Steps; step++) begin : g_passed
    always_ff @(posedge clk_i) begin
      if (!rst_ni || clear) begin
        passed_q[step] <= '0;
      end else begin
        passed_q[step] <= passed_q[step] + CountW'(emit_q[step]);
      end
    end
  end

  function automatic index_t pixels_in(logic [CountW-1:0] beats_left);
    return (index_t'(beats_left) < index_t'(pixels)) ? index_t'(beats_left) : index_t'(pixels);
  endfunction

  assign beats_out = beats_q;
  assign out_all   = passed_q[Steps];
  assign out_real  = CountW'(pixels_in(passed_q[Steps]));
  assign empty     = !in_valid && !valid_b && (emit_q == '0) && (live_q == '0);

  always_ff @(posedge clk_i) begin
    if (rst_ni && open) begin
      assert (emit_shifted == index_t'(passed_q[0]) + index_t'(emit_q[0]));
    end
  end

  for (genvar step = 0; step <= Steps; step++) begin : g_flight
    if (step > 0) begin : g_link
      always_ff @(posedge clk_i) begin
        if (rst_ni && open) begin
          assert (index_t'(passed_q[step-1]) == index_t'(passed_q[step]) + index_t'(emit_q[step]));
        end
      end
    end

    if (step < Steps) begin : g_live
      always_ff @(posedge clk_i) begin
        if (rst_ni && open && emit_q[step]) begin
          assert (live_q[step] == (passed_q[step] < pixels));
        end
        if (rst_ni) begin
          assert (!live_q[step] || emit_q[step]);
        end
      end
    end else begin : g_out
      always_ff @(posedge clk_i) begin
        if (rst_ni && open && emit_q[step]) begin
          assert (out_pad == (passed_q[step] >= pixels));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  // The last input beat reaches the stage DrainBase - 1 cycles after the pass
  // inputs are complete, and then moves one step a cycle.
  always_ff @(posedge clk_i) begin
    if (rst_ni && open && complete) begin
      assert (32'(quiet) < DrainBase || !in_valid);
      assert (32'(quiet) < DrainBase + 1 || !valid_b);
    end
  end

  for (genvar step = 0; step <= Steps; step++) begin : g_drain
    always_ff @(posedge clk_i) begin
      if (rst_ni && open && complete) begin
        assert (32'(quiet) < DrainBase + step + 2 || !emit_q[step]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port register
  // ---------------------------------------------------------------------------
  // The beat in the port register is counted as it leaves it
  always_ff @(posedge clk_i) begin
    if (rst_ni && open && in_valid) begin
      if (FLOWS) begin
        assert (flow_ok(beats, in_flow));
      end
      if (RECORDS) begin
        assert (rec_ok(beats, in_rec_tag));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // The beat in the input register is beat shifted, centred on beat
  // shifted - lead.
  index_t center;

  assign center = shifted - lead;

  always_ff @(posedge clk_i) begin
    if (rst_ni && open && valid_b) begin
      assert (emit_b == (center >= 0));
      assert (real_b == ((center >= 0) && (center < index_t'(pixels))));
      if (real_b) begin
        assert (left_b == (center[$clog2(MAX_WIDTH)-1:0] == '0));
        assert (right_b == (center[$clog2(MAX_WIDTH)-1:0] == '1));
        assert (top_b == (center < index_t'(MAX_WIDTH)));
        assert (bottom_b == (center >= index_t'(pixels) - index_t'(MAX_WIDTH)));
      end
      if (FLOWS) begin
        assert (flow_ok(shifted, flow_b));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (rows_ptr_q == $clog2(Depth)'(pairs));
      assert (rec_ptr_q == $clog2(Depth)'(pairs));
      assert (rows_odd_q == ((beats_q != '0) && !beats_q[0]));
      assert (rec_odd_q == rows_odd_q);
      assert (rec_pending_q == rows_pending_q);
      assert (!rows_pending_q || (beats_q[0] && valid_b));
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line contents
  // ---------------------------------------------------------------------------
  // Pair p holds beats 2p and 2p+1 and sits at address p mod Depth. A read at
  // even beat 2q returns pair q - Depth.
  index_t read_pair;
  index_t prev_pair;
  index_t pending_pair;

  assign pending_pair = reads - index_t'(1) - index_t'(Depth);

  assign read_pair = captured - index_t'(1) - index_t'(Depth);
  assign prev_pair = captured - index_t'(2) - index_t'(Depth);

  if (FLOWS) begin : g_flow_lines
    always_ff @(posedge clk_i) begin
      if (rst_ni && open) begin
        assert (!beats_q[0] || flow_ok(last_even, rows_item_prev_q));
        if (rows_pending_q) begin
          assert (flow_ok(2 * pending_pair, rows_rdata[31:0]));
          assert (flow_ok(2 * pending_pair - index_t'(MAX_WIDTH), rows_rdata[63:32]));
          assert (flow_ok(2 * pending_pair + 1, rows_rdata[95:64]));
          assert (flow_ok(2 * pending_pair + 1 - index_t'(MAX_WIDTH), rows_rdata[127:96]));
        end
        if (captured > 0) begin
          assert (flow_ok(2 * read_pair, rows_word_q[31:0]));
          assert (flow_ok(2 * read_pair - index_t'(MAX_WIDTH), rows_word_q[63:32]));
          assert (flow_ok(2 * read_pair + 1, rows_word_q[95:64]));
          assert (flow_ok(2 * read_pair + 1 - index_t'(MAX_WIDTH), rows_word_q[127:96]));
        end
        if (captured > 1) begin
          assert (flow_ok(2 * prev_pair + 1, rows_prev_high_q[31:0]));
          assert (flow_ok(2 * prev_pair + 1 - index_t'(MAX_WIDTH), rows_prev_high_q[63:32]));
        end
      end
    end
  end

  if (RECORDS) begin : g_rec_lines
    always_ff @(posedge clk_i) begin
      if (rst_ni && open) begin
        assert (!beats_q[0] || rec_ok(last_even, rec_item_prev_tag));
        if (rec_pending_q) begin
          assert (rec_ok(2 * pending_pair, rec_rdata_tags[0]));
          assert (rec_ok(2 * pending_pair + 1, rec_rdata_tags[1]));
        end
        if (captured > 0) begin
          assert (rec_ok(2 * read_pair, rec_word_tags[0]));
          assert (rec_ok(2 * read_pair + 1, rec_word_tags[1]));
        end
        if (captured > 1) begin
          assert (rec_ok(2 * prev_pair + 1, rec_prev_high_tag));
        end
      end
    end
  end

  for (genvar address = 0; address < Depth; address++) begin : g_address

    // Latest pair written at this address
    index_t pair;

    assign pair = (((pairs - index_t'(1) - index_t'(address)) >>> $clog2(
        Depth
    )) <<< $clog2(
        Depth
    )) + index_t'(address);

    if (FLOWS) begin : g_flow
      always_ff @(posedge clk_i) begin
        if (rst_ni && open && (pairs > index_t'(address))) begin
          assert (flow_ok(2 * pair, rows_mem[address][31:0]));
          assert (flow_ok(2 * pair - index_t'(MAX_WIDTH), rows_mem[address][63:32]));
          assert (flow_ok(2 * pair + 1, rows_mem[address][95:64]));
          assert (flow_ok(2 * pair + 1 - index_t'(MAX_WIDTH), rows_mem[address][127:96]));
        end
      end
    end

    if (RECORDS) begin : g_rec
      always_ff @(posedge clk_i) begin
        if (rst_ni && open && (pairs > index_t'(address))) begin
          assert (rec_ok(2 * pair, rec_mem_tags[address][0]));
          assert (rec_ok(2 * pair + 1, rec_mem_tags[address][1]));
        end
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Column c of the south row holds beat shifted-1-c, the rows above it the
  // beats one and two rows earlier.
  if (FLOWS) begin : g_window
    for (genvar row = 0; row < 3; row++) begin : g_row
      for (genvar col = 0; col < 3; col++) begin : g_col
        always_ff @(posedge clk_i) begin
          if (rst_ni && open) begin
            assert (flow_ok(shifted - index_t'(1 + col) - index_t'((2 - row) * MAX_WIDTH), win_q[row][col]));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record pipeline
  // ---------------------------------------------------------------------------
  // Step k holds the last pixel that reached it
  index_t reached[Steps+1];

  always_comb begin
    reached[0] = real_shifted;
    for (int step = 1; step <= Steps; step++) begin
      reached[step] = pixels_in(passed_q[step-1]);
    end
  end

  assign windows = CountW'(reached[1]);

  if (RECORDS) begin : g_rec_pipe

    for (genvar step = 0; step < Steps; step++) begin : g_step
      always_ff @(posedge clk_i) begin
        if (rst_ni && open && (reached[step] > 0)) begin
          assert (rec_tags[step] == watched(reached[step] - index_t'(1)));
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && open && (reached[Steps] > 0)) begin
        assert (out_rec_tag == watched(reached[Steps] - index_t'(1)));
      end
    end
  end

endmodule
