// =============================================================================
// sgof_sgm_select_chk.sv : select unit word order and range assertions
// =============================================================================

module sgof_sgm_select_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_DISP = SgmDefaultMaxDisp,
    parameter int unsigned SeqW     = 9
) (
    input logic      clk_i,
    input logic      rst_ni,
    input sgm_cfg_t  cfg,
    input logic      start,
    input logic      flush,
    input logic      in_valid,
    input sgm_slot_t in_slot,

    input logic even_valid,
    input logic even_ready,
    input logic odd_valid,
    input logic odd_ready,

    input logic       quotient_valid,
    input logic [4:0] quotient,

    input logic minima_read_updating,
    input logic minima_read_writing,

    input logic            emit_a,
    input logic [SeqW-1:0] emit_seq_a,
    input logic            store_a,
    input logic [SeqW-1:0] store_seq_a,
    input logic            fetch_a,
    input logic [SeqW-1:0] match_seq_a,
    input logic [SeqW-1:0] final_a,

    input logic            emit_b,
    input logic [SeqW-1:0] emit_seq_b,
    input logic            store_b,
    input logic [SeqW-1:0] store_seq_b,
    input logic            fetch_b,
    input logic [SeqW-1:0] match_seq_b,
    input logic [SeqW-1:0] final_b
);

  // Cycles from the left result read to the word on its channel
  localparam int unsigned EmitToWord = 4;

  // A word waits NDISP pixels for its right pixel, and the pixels that arrive
  // during the nine cycles from the last slot to the word add at most three,
  // because a step lasts at least four cycles
  localparam int unsigned InflightSlack = 4;

  localparam int unsigned Seqs = 2 ** SeqW;

  logic [     1:0] word;
  logic [     1:0] emit;
  logic [     1:0] store;
  logic [     1:0] fetch;
  logic [SeqW-1:0] emit_seq   [2];
  logic [SeqW-1:0] store_seq  [2];
  logic [SeqW-1:0] match_seq  [2];
  logic [SeqW-1:0] final_seq  [2];

  logic [    31:0] in_count_q [2];
  logic [    31:0] out_count_q[2];
  logic [DimW-1:0] in_x_q     [2];
  logic [DimW-1:0] out_x_q    [2];
  logic [DimW-1:0] shadow_x_q [2] [Seqs];
  logic [DimW-1:0] word_x     [2];
  logic [    31:0] inflight   [2];

  assign word      = {odd_valid, even_valid};
  assign emit      = {emit_b, emit_a};
  assign store     = {store_b, store_a};
  assign fetch     = {fetch_b, fetch_a};
  assign emit_seq  = '{emit_seq_a, emit_seq_b};
  assign store_seq = '{store_seq_a, store_seq_b};
  assign match_seq = '{match_seq_a, match_seq_b};
  assign final_seq = '{final_a, final_b};

  // ---------------------------------------------------------------------------
  // Channel handshake
  // ---------------------------------------------------------------------------
  a_even_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) even_valid |-> even_ready)
  else $error("even word sent without ready, the credit count is wrong");

  a_odd_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) odd_valid |-> odd_ready)
  else $error("odd word sent without ready, the credit count is wrong");

  // ---------------------------------------------------------------------------
  // Input slot order
  // ---------------------------------------------------------------------------
  a_in_group_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid |->
      (in_slot.first == (in_slot.group == '0)) &&
      (in_slot.last == (GroupsW'(in_slot.group) == cfg.groups - GroupsW'(1))))
  else $error("slot group %0d with first %0d last %0d", in_slot.group, in_slot.first, in_slot.last);

  a_in_groups_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) in_valid && !in_slot.last |=>
      in_valid && (in_slot.group == $past(
      in_slot.group
  ) + 1'b1) && (in_slot.x == $past(
      in_slot.x
  )) && (in_slot.row_b == $past(
      in_slot.row_b
  )))
  else $error("slots of one pixel are not in consecutive cycles");

  // ---------------------------------------------------------------------------
  // Pixel and word counts per row kind
  // ---------------------------------------------------------------------------
  // The emit delay line reaches EmitToWord cycles back, so the word order
  // check waits that long after a reset
  logic [2:0] since_reset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 3'(EmitToWord)) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  for (genvar row = 0; row < 2; row++) begin : g_row
    logic            emit_delay_q    [EmitToWord];
    logic [SeqW-1:0] emit_seq_delay_q[EmitToWord];

    always_ff @(posedge clk_i) begin
      emit_delay_q[0]     <= emit[row];
      emit_seq_delay_q[0] <= emit_seq[row];
      for (int unsigned stage = 1; stage < EmitToWord; stage++) begin
        emit_delay_q[stage]     <= emit_delay_q[stage-1];
        emit_seq_delay_q[stage] <= emit_seq_delay_q[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || start || flush) begin
        in_count_q[row]  <= '0;
        out_count_q[row] <= '0;
        in_x_q[row]      <= '0;
        out_x_q[row]     <= '0;
      end else begin
        if (in_valid && in_slot.last && (in_slot.row_b == 1'(row))) begin
          in_count_q[row] <= in_count_q[row] + 1;
          in_x_q[row]     <= in_slot.last_col ? '0 : in_slot.x + 1'b1;
        end
        if (word[row]) begin
          out_count_q[row] <= out_count_q[row] + 1;
          out_x_q[row]     <= (out_x_q[row] == cfg.width - 1'b1) ? '0 : out_x_q[row] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid && in_slot.last && (in_slot.row_b == 1'(row))) begin
        shadow_x_q[row][in_count_q[row][SeqW-1:0]] <= in_slot.x;
      end
    end

    assign word_x[row]   = shadow_x_q[row][out_count_q[row][SeqW-1:0]];
    assign inflight[row] = in_count_q[row] - out_count_q[row];

    a_in_raster :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid && in_slot.first &&
        (in_slot.row_b == 1'(row)) |->
        (in_slot.x == in_x_q[row]) && (in_slot.last_col == (in_slot.x == cfg.width - 1'b1)))
    else $error("row kind %0d: pixel x %0d, expected %0d", row, in_slot.x, in_x_q[row]);

    // Every word belongs to an admitted pixel, and none is held back for long
    a_word_has_pixel :
    assert property (@(posedge clk_i) disable iff (!rst_ni) word[row] |-> inflight[row] != 0)
    else $error("row kind %0d: word with no pixel in flight", row);

    a_inflight_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inflight[row] <= 32'(cfg.ndisp) + InflightSlack)
    else $error("row kind %0d: %0d pixels without a word", row, inflight[row]);

    // The k-th word of a row kind is pixel k, so x runs 0 to W-1 in every row
    a_word_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (since_reset_q == 3'(EmitToWord)) && word[row] |->
        emit_delay_q[EmitToWord-1] && (emit_seq_delay_q[EmitToWord-1] == out_count_q[row][SeqW-1:0]) &&
        (word_x[row] == out_x_q[row]))
    else
      $error(
          "row kind %0d: word %0d has x %0d, expected x %0d", row, out_count_q[row], word_x[row], out_x_q[row]
      );

    // Left delay and right banks keep their entries until read
    a_left_no_overrun :
    assert property (@(posedge clk_i) disable iff (!rst_ni) store[row] |->
        (store_seq[row] - emit_seq[row]) < SeqW'(MAX_DISP))
    else $error("row kind %0d: left result %0d overwrites one not yet sent", row, store_seq[row]);

    a_right_read_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fetch[row] |->
        ((final_seq[row] - match_seq[row]) != '0) && ((final_seq[row] - match_seq[row]) <= SeqW'(2 * MAX_DISP)))
    else $error("row kind %0d: right pixel %0d read while not final or overwritten", row, match_seq[row]);

  end

  // ---------------------------------------------------------------------------
  // Minima read-modify-write
  // ---------------------------------------------------------------------------
  // A group word read again before its update is written back would lose that
  // update. Two groups per pixel keep the same word four cycles apart.
  a_minima_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !minima_read_updating && !minima_read_writing)
  else $error("minima word read while its previous update is still in flight");

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  a_quotient_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quotient_valid |-> quotient <= 5'd16)
  else $error("subpixel quotient %0d above 16", quotient);

endmodule

bind sgof_sgm_select sgof_sgm_select_chk #(
    .MAX_DISP(MAX_DISP),
    .SeqW    (SeqW)
) u_sgof_sgm_select_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg(ctl.cfg),
    .start(ctl.start),
    .flush(ctl.flush),
    .in_valid(in.valid),
    .in_slot(in.word.slot),
    .even_valid(even_out.valid),
    .even_ready(even_out.ready),
    .odd_valid(odd_out.valid),
    .odd_ready(odd_out.ready),
    .quotient_valid(u_div.valid_o),
    .quotient(u_div.step_quot_q[4]),
    .minima_read_updating(u_right.read_en && u_right.update_valid_q &&
        ({u_right.row_b_i, u_right.group_i} == {u_right.update_tag_q.row_b, u_right.update_tag_q.group})),
    .minima_read_writing(u_right.read_en && u_right.write_valid_q &&
        (u_right.read_addr == {u_right.write_row_b_q, u_right.write_group_q})),
    .emit_a(u_row_a.emit),
    .emit_seq_a(u_row_a.emit_q),
    .store_a(u_row_a.left_valid_i),
    .store_seq_a(u_row_a.left_seq_i),
    .fetch_a(u_row_a.fetch_valid_q && !u_row_a.left_read.beyond),
    .match_seq_a(u_row_a.match_seq),
    .final_a(u_row_a.final_q),
    .emit_b(u_row_b.emit),
    .emit_seq_b(u_row_b.emit_q),
    .store_b(u_row_b.left_valid_i),
    .store_seq_b(u_row_b.left_seq_i),
    .fetch_b(u_row_b.fetch_valid_q && !u_row_b.left_read.beyond),
    .match_seq_b(u_row_b.match_seq),
    .final_b(u_row_b.final_q)
);
