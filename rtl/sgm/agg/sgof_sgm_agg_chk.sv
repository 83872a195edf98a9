// =============================================================================
// sgof_sgm_agg_chk.sv : aggregator slot timing and enable assertions
// =============================================================================

module sgof_sgm_agg_chk
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            flush,
    input logic            in_valid,
    input sgm_slot_t       in_slot,
    input logic            out_valid,
    input sgm_slot_t       out_slot,
    input logic      [2:0] line_read,
    input logic      [2:0] skew_read,
    input logic            read_valid,
    input logic            read_row_b
);

  // ---------------------------------------------------------------------------
  // Input schedule the recurrences rely on
  // ---------------------------------------------------------------------------
  a_first_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid && in_slot.first |-> in_slot.group == '0)
  else $error("first slot of a pixel is not group 0");

  a_groups_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      in_valid && !in_slot.last |=> in_valid && !in_slot.first
          && in_slot.row_b == $past(
      in_slot.row_b
  ) && in_slot.x == $past(
      in_slot.x
  ) && in_slot.group == $past(
      in_slot.group
  ) + 1'b1)
  else $error("groups of a pixel not in consecutive clocks");

  // The other row's half lies between two pixels of one row
  a_row_gap_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      in_valid && in_slot.last |=> !(in_valid && in_slot.row_b == $past(
      in_slot.row_b
  )))
  else $error("pixel of the same row one clock after a last group");

  a_row_gap_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      in_valid && in_slot.last |=> ##1 !(in_valid && in_slot.row_b == $past(
      in_slot.row_b, 2
  )))
  else $error("pixel of the same row two clocks after a last group");

  // ---------------------------------------------------------------------------
  // Output spacing
  // ---------------------------------------------------------------------------
  logic      [Latency:1] valid_shadow;
  sgm_slot_t [Latency:1] slot_shadow;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      valid_shadow <= '0;
    end else begin
      valid_shadow <= {valid_shadow[Latency-1:1], in_valid};
    end
    slot_shadow <= {slot_shadow[Latency-1:1], in_slot};
  end

  a_out_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == valid_shadow[Latency])
  else $error("output slot not %0d clocks after its input slot", Latency);

  a_out_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_slot == slot_shadow[Latency])
  else $error("output tag differs from the input tag");

  // ---------------------------------------------------------------------------
  // RAM reads only for valid slots, requested a clock before StageIn
  // ---------------------------------------------------------------------------
  a_line_read_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_read != '0 |=> read_valid && !read_row_b)
  else $error("path RAM read without a valid A slot");

  a_skew_read_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skew_read != '0 |=> read_valid && read_row_b)
  else $error("skew buffer read without a valid B slot");

endmodule

bind sgof_sgm_agg sgof_sgm_agg_chk u_sgof_sgm_agg_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush     (ctl.flush),
    .in_valid  (in.valid),
    .in_slot   (in.word.slot),
    .out_valid (out.valid),
    .out_slot  (out.word.slot),
    .line_read ({u_top_left.line_read, u_top.line_read, u_top_right.line_read}),
    .skew_read ({u_top_left.skew_read, u_top.skew_read, u_top_right.skew_read}),
    .read_valid(valid_q[StageIn]),
    .read_row_b(slot_q[StageIn].row_b)
);
