// =============================================================================
// sgof_sgm_select_order_sva.sv : write stream order as simulation assertions
// =============================================================================

// Counts, per row kind, the pixels that enter the unit, the left results
// stored, the words read out and the words written. Word j must read entry
// j mod MAX_DISP after pixel j was stored there and before pixel j + MAX_DISP
// replaces it. Every word of a job must be out before the next start.
module sgof_sgm_select_order_sva
  import sgof_sgm_pkg::*;
#(
    parameter  int unsigned MAX_DISP    = SgmDefaultMaxDisp,
    parameter  int unsigned SeqW        = 9,
    parameter  int unsigned LeftLatency = 11,
    parameter  int unsigned WordLatency = 4,
    localparam int unsigned LeftW       = $clog2(MAX_DISP)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start,
    input logic flush,

    input logic      in_valid,
    input sgm_slot_t in_slot,

    input logic             left_we   [2],
    input logic [LeftW-1:0] left_waddr[2],
    input logic [ SeqW-1:0] left_seq  [2],
    input logic             emit      [2],
    input logic [LeftW-1:0] emit_addr [2],
    input logic             out_valid [2]
);

  longint unsigned admitted     [2];
  longint unsigned stored       [2];
  longint unsigned emitted      [2];
  longint unsigned written      [2];
  longint unsigned words_all    [2];
  logic            flushed_q;
  logic            pixel_line_q [2] [LeftLatency:1];
  logic            emit_line_q  [2] [WordLatency:1];
  int unsigned     jobs_checked;

  // ---------------------------------------------------------------------------
  // Counts per row kind
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flushed_q    <= 1'b0;
      jobs_checked <= 0;
      words_all    <= '{default: 0};
    end else begin
      if (flush) begin
        flushed_q <= 1'b1;
      end else if (start) begin
        flushed_q <= 1'b0;
        if (!flushed_q && (admitted[0] + admitted[1] != 0)) begin
          jobs_checked <= jobs_checked + 1;
        end
      end
    end
    for (int kind = 0; kind < 2; kind++) begin
      if (!rst_ni || start || flush) begin
        admitted[kind] <= 0;
        stored[kind]   <= 0;
        emitted[kind]  <= 0;
        written[kind]  <= 0;
      end else begin
        admitted[kind] <= admitted[kind] + longint'(in_valid && in_slot.last && (in_slot.row_b == kind));
        stored[kind] <= stored[kind] + longint'(left_we[kind]);
        emitted[kind] <= emitted[kind] + longint'(emit[kind]);
        written[kind] <= written[kind] + longint'(out_valid[kind]);
        words_all[kind] <= words_all[kind] + longint'(out_valid[kind]);
      end
      if (!rst_ni || flush) begin
        pixel_line_q[kind] <= '{default: 1'b0};
        emit_line_q[kind]  <= '{default: 1'b0};
      end else begin
        pixel_line_q[kind][1] <= in_valid && in_slot.last && (in_slot.row_b == kind);
        emit_line_q[kind][1]  <= emit[kind];
        for (int stage = 2; stage <= LeftLatency; stage++) begin
          pixel_line_q[kind][stage] <= pixel_line_q[kind][stage-1];
        end
        for (int stage = 2; stage <= WordLatency; stage++) begin
          emit_line_q[kind][stage] <= emit_line_q[kind][stage-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions per row kind
  // ---------------------------------------------------------------------------
  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    a_left_stored_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) left_we[kind] == pixel_line_q[kind][LeftLatency])
    else $error("row kind %0d: left result stored out of turn", kind);

    a_left_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        left_we[kind] |-> left_waddr[kind] == LeftW'(stored[kind]) && left_seq[kind] == SeqW'(stored[kind]))
    else $error("row kind %0d: pixel %0d stored in entry %0d", kind, stored[kind], left_waddr[kind]);

    a_emit_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        emit[kind] |-> emit_addr[kind] == LeftW'(emitted[kind]) && emitted[kind] < stored[kind])
    else
      $error(
          "row kind %0d: word %0d reads entry %0d with %0d stored",
          kind,
          emitted[kind],
          emit_addr[kind],
          stored[kind]
      );

    a_entry_not_reused :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stored[kind] <= emitted[kind] + MAX_DISP)
    else
      $error(
          "row kind %0d: pixel %0d stored over word %0d before it left", kind, stored[kind], emitted[kind]
      );

    a_word_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid[kind] == emit_line_q[kind][WordLatency])
    else $error("row kind %0d: word not %0d clocks after its read", kind, WordLatency);

    a_words_admitted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) written[kind] <= admitted[kind])
    else $error("row kind %0d: more words than pixels", kind);

    a_job_complete :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start && !flushed_q |-> written[kind] == admitted[kind])
    else
      $error(
          "row kind %0d: %0d words of %0d pixels out at the next start", kind, written[kind], admitted[kind]
      );
  end

  final begin
    $display("select order: %0d jobs complete at their next start, %0d even and %0d odd words", jobs_checked,
             words_all[0], words_all[1]);
    if (!flushed_q && (written[0] != admitted[0] || written[1] != admitted[1])) begin
      $error("select order: %0d of %0d even and %0d of %0d odd words out at the end", written[0],
             admitted[0], written[1], admitted[1]);
    end
    if (words_all[0] == 0 || words_all[1] == 0) begin
      $error("select order: no word checked on one stream");
    end
  end

endmodule

bind sgof_sgm_select sgof_sgm_select_order_sva #(
    .MAX_DISP(MAX_DISP),
    .SeqW    (SeqW)
) u_sgof_sgm_select_order_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start     (ctl.start),
    .flush     (ctl.flush),
    .in_valid  (in.valid),
    .in_slot   (in.word.slot),
    .left_we   ('{u_row_a.u_left.we_i, u_row_b.u_left.we_i}),
    .left_waddr('{u_row_a.u_left.waddr_i, u_row_b.u_left.waddr_i}),
    .left_seq  ('{u_row_a.left_seq_i, u_row_b.left_seq_i}),
    .emit      ('{u_row_a.emit, u_row_b.emit}),
    .emit_addr ('{u_row_a.u_left.raddr_i, u_row_b.u_left.raddr_i}),
    .out_valid ('{even_out.valid, odd_out.valid})
);
