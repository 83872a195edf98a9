// =============================================================================
// sgof_sgm_select_order_prop.sv : formal check of one write stream's order
// =============================================================================

// Word j of a stream must carry pixel j of its row kind: pixel j's left
// result is stored at a fixed latency in entry j mod MAX_DISP, word j reads
// that entry before it is reused, and leaves a fixed latency after its read.
// The harness counts the pixels that have entered the unit.
module sgof_sgm_select_order_prop #(
    parameter  int unsigned MAX_DISP     = 32,
    parameter  int unsigned CountW       = 8,
    parameter  int unsigned SeqW         = 7,
    parameter  int unsigned LeftLatency  = 11,
    parameter  int unsigned WordLatency  = 4,
    parameter  int unsigned FinalLatency = 5,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned NDISP        = 32,
    parameter  int unsigned GROUPS       = 2,
    parameter  int unsigned DRAIN        = 80,
    parameter  int unsigned QuietW       = 7,
    localparam int unsigned LeftW        = $clog2(MAX_DISP)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear,
    input logic flush,

    input logic              pixel_in,  // last slot of a pixel of this kind
    input logic [CountW-1:0] admitted,  // pixels in before this clock
    input logic              ended,     // no job running
    input logic [QuietW-1:0] quiet,     // clocks since the last slot, up to DRAIN

    input logic             left_we,
    input logic [LeftW-1:0] left_waddr,
    input logic             emit,
    input logic [LeftW-1:0] emit_addr,
    input logic             out_valid,

    input logic [SeqW-1:0] in_seq,      // pixel number the unit gives the next pixel
    input logic [SeqW-1:0] left_seq,
    input logic [SeqW-1:0] stored_seq,
    input logic [SeqW-1:0] emit_seq,
    input logic [SeqW-1:0] final_seq
);

  logic drained;

  assign drained = ended && (32'(quiet) == DRAIN);

  logic [CountW-1:0] stored_q;
  logic [CountW-1:0] emitted_q;
  logic [CountW-1:0] written_q;
  logic [LeftLatency:1] pixel_line_q;
  logic [WordLatency:1] emit_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      stored_q  <= '0;
      emitted_q <= '0;
      written_q <= '0;
    end else begin
      stored_q  <= stored_q + CountW'(left_we);
      emitted_q <= emitted_q + CountW'(emit);
      written_q <= written_q + CountW'(out_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      pixel_line_q <= '0;
      emit_line_q  <= '0;
    end else begin
      pixel_line_q <= {pixel_line_q[LeftLatency-1:1], pixel_in};
      emit_line_q  <= {emit_line_q[WordLatency-1:1], emit};
    end
  end

  // ---------------------------------------------------------------------------
  // Words in flight
  // ---------------------------------------------------------------------------
  logic [CountW-1:0] pixels_pending;
  logic [CountW-1:0] words_pending;

  always_comb begin
    pixels_pending = '0;
    for (int stage = 1; stage <= LeftLatency; stage++) begin
      pixels_pending = pixels_pending + CountW'(pixel_line_q[stage]);
    end
    words_pending = '0;
    for (int stage = 1; stage <= WordLatency; stage++) begin
      words_pending = words_pending + CountW'(emit_line_q[stage]);
    end
  end

  // ---------------------------------------------------------------------------
  // Final right pixels
  // ---------------------------------------------------------------------------
  // After pixel x of a row the right pixels up to x - NDISP + 1 are final, and
  // the whole row after its last pixel.
  logic [CountW-1:0] judged;
  logic [CountW-1:0] latest_x;
  logic [CountW-1:0] final_count;

  always_comb begin
    judged = admitted;
    for (int stage = 1; stage < FinalLatency; stage++) begin
      judged = judged - CountW'(pixel_line_q[stage]);
    end
    latest_x = CountW'(32'(judged - CountW'(1)) % WIDTH);
    if (judged == '0) begin
      final_count = '0;
    end else if (32'(latest_x) == WIDTH - 1) begin
      final_count = judged;
    end else if (32'(latest_x) >= NDISP - 1) begin
      final_count = CountW'(32'(judged) + 1 - NDISP);
    end else begin
      final_count = judged - CountW'(1) - latest_x;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Pixel j stored once, in entry j
      assert (left_we == pixel_line_q[LeftLatency]);
      assert (!left_we || ((left_waddr == LeftW'(stored_q)) && (left_seq == SeqW'(stored_q))));

      // Word j reads entry j after its store and before its reuse
      assert (!emit || (emit_addr == LeftW'(emitted_q)));
      assert (!emit || (emitted_q < stored_q));
      assert (32'(stored_q) <= 32'(emitted_q) + MAX_DISP);

      // Word j leaves a fixed time after its read, and every pixel leaves
      assert (out_valid == emit_line_q[WordLatency]);
      assert (written_q <= admitted);
      assert (!drained || (written_q == admitted));

      // Helpers
      assert (admitted == stored_q + pixels_pending);
      assert (emitted_q == written_q + words_pending);
      assert (emitted_q <= stored_q);
      assert (in_seq == SeqW'(admitted));
      assert (stored_seq == SeqW'(stored_q));
      assert (emit_seq == SeqW'(emitted_q));

      // Helpers: once a job has ended, every pixel is stored and final, and
      // the words left go out one a clock
      for (int stage = 1; stage <= LeftLatency; stage++) begin
        assert (!(32'(quiet) >= stage) || !pixel_line_q[stage]);
      end
      assert (final_seq == SeqW'(final_count));
      assert (emitted_q <= final_count);
      assert ((32'(final_count) > 32'(stored_q)) || (emitted_q == final_count)
              || (32'(final_count - emitted_q) + (2 * GROUPS - 1) * 32'(stored_q - final_count) <= MAX_DISP));
      assert (!(ended && (32'(quiet) > LeftLatency))
              || (stored_q == emitted_q) || (32'(stored_q - emitted_q) + 32'(quiet) + WordLatency < DRAIN));
      for (int stage = 1; stage <= WordLatency; stage++) begin
        assert (!(ended && (32'(quiet) > LeftLatency + stage) && emit_line_q[stage])
                || (32'(quiet) - stage + WordLatency < DRAIN));
      end
    end
  end

endmodule
