// =============================================================================
// sgof_sgm_census_power_chk.sv : line RAM enable and operand hold assertions
// =============================================================================

module sgof_sgm_census_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned Rows       = 10,
    parameter int unsigned Taps       = 7,
    parameter int unsigned WindowRows = 8
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            start,
    input logic                                            flush,
    input sgm_cfg_t                                        cfg,
    input logic                                            left_accept,
    input logic                                            right_accept,
    input logic                                            engine_active,
    input logic             [          DimW-1:0]           pair,
    input logic             [          DimW-1:0]           last_pair,
    input logic             [          Rows-1:0]           used,
    input logic             [          Rows-1:0]           read,
    input logic             [          Rows-1:0]           left_enable,
    input logic             [          Rows-1:0]           right_enable,
    input logic             [          Rows-1:0]           left_write,
    input logic             [          Rows-1:0]           right_write,
    input logic                                            shift_valid,
    input logic             [          Taps-1:0][PixW-1:0] left_window  [WindowRows],
    input logic             [          Taps-1:0][PixW-1:0] right_window [WindowRows],
    input logic                                            census_valid,
    input census_t                                         left_a,
    input census_t                                         left_b,
    input census_t                                         right_a,
    input census_t                                         right_b,
    input logic                                            admit,
    input logic                                            a_pending,
    input logic                                            b_next_valid,
    input logic             [2*CensusW+DimW+1:0]           step_a,
    input logic             [  2*CensusW+DimW:0]           step_b,
    input logic                                            step_active,
    input logic                                            step_half_b,
    input logic                                            step_b_valid,
    input logic                                            slot_valid,
    input logic                                            out_valid,
    input sgm_census_word_t                                out_word
);

  // ---------------------------------------------------------------------------
  // Job end
  // ---------------------------------------------------------------------------
  // The job is over once both frames are taken and every slot has left
  logic        open;
  logic [31:0] left_pixels;
  logic [31:0] right_pixels;
  logic [31:0] slots_out;
  logic [31:0] pixels_total;
  logic [31:0] slots_total;
  logic        idle;

  assign pixels_total = 32'(cfg.width) * 32'(cfg.height);
  assign slots_total  = pixels_total * 32'(cfg.groups);
  assign idle         = !open && !start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      open         <= 1'b0;
      left_pixels  <= '0;
      right_pixels <= '0;
      slots_out    <= '0;
    end else if (start) begin
      open         <= 1'b1;
      left_pixels  <= '0;
      right_pixels <= '0;
      slots_out    <= '0;
    end else if (open) begin
      left_pixels <= left_pixels + 32'(left_accept);
      right_pixels <= right_pixels + 32'(right_accept);
      slots_out <= slots_out + 32'(out_valid);
      open         <= !((left_pixels == pixels_total) && (right_pixels == pixels_total) &&
                        (slots_out == slots_total));
    end
  end

  // ---------------------------------------------------------------------------
  // Line RAM enables
  // ---------------------------------------------------------------------------
  for (genvar row = 0; row < Rows; row++) begin : g_row
    a_left_enable_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) left_enable[row] |-> left_write[row] || read[row])
    else $error("left line RAM %0d enabled with no write and no read", row);

    a_right_enable_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) right_enable[row] |-> right_write[row] || read[row])
    else $error("right line RAM %0d enabled with no write and no read", row);
  end

  a_read_used_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read != '0 |-> engine_active && ((read & ~used) == '0))
  else $error("line RAM read outside the rows of the running pair");

  a_read_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read != '0 |-> (pair <= last_pair))
  else $error("line RAM read after the last row pair");

  a_idle_rams :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> (left_enable == '0) && (right_enable == '0) && (read == '0))
  else $error("line RAM enabled while no job is open");

  // ---------------------------------------------------------------------------
  // Window and census operands
  // ---------------------------------------------------------------------------
  // The taps are packed first, because Verilator stops with an internal
  // fault on an unpacked array inside an assertion.
  logic [WindowRows-1:0][Taps-1:0][PixW-1:0] left_taps;
  logic [WindowRows-1:0][Taps-1:0][PixW-1:0] right_taps;

  always_comb begin
    for (int unsigned offset = 0; offset < WindowRows; offset++) begin
      left_taps[offset]  = left_window[offset];
      right_taps[offset] = right_window[offset];
    end
  end

  a_window_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shift_valid |=> $stable(
      left_taps
  ) && $stable(
      right_taps
  ))
  else $error("census window shifts without a column tick");

  a_census_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !census_valid |=> $stable(
      left_a
  ) && $stable(
      left_b
  ) && $stable(
      right_a
  ) && $stable(
      right_b
  ))
  else $error("census registers loaded without a column");

  // ---------------------------------------------------------------------------
  // Step and slot registers
  // ---------------------------------------------------------------------------
  a_step_a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(admit && a_pending) |=> $stable(step_a))
  else $error("A step register loaded without an admitted A pixel");

  a_step_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(admit && b_next_valid) |=> $stable(step_b))
  else $error("B step register loaded without an admitted B pixel");

  a_slot_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid |=> $stable(out_word) && !out_valid)
  else $error("slot word loaded without a valid slot");

  // The B half of a step whose pair has no row B leaves its G clocks empty
  a_empty_b_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush || start)
      step_active && step_half_b && !step_b_valid |-> !slot_valid ##1 $stable(
      out_word
  ) && !out_valid)
  else $error("empty B half drives a slot");

  a_idle_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> !admit && !shift_valid && !census_valid && !slot_valid && !out_valid)
  else $error("census pipeline active while no job is open");

endmodule

bind sgof_sgm_census sgof_sgm_census_power_chk #(
    .Rows      (Rows),
    .Taps      (Taps),
    .WindowRows(WindowRows)
) u_sgof_sgm_census_power_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start(ctl.start),
    .flush(ctl.flush),
    .cfg(ctl.cfg),
    .left_accept(left_in.valid && left_in.ready),
    .right_accept(right_in.valid && right_in.ready),
    .engine_active((state == EngineWait) || (state == EngineRun)),
    .pair(pair),
    .last_pair(last_pair),
    .used(used),
    .read(read),
    .left_enable({
      u_left_lines.g_row[9].u_ram.en_i,
      u_left_lines.g_row[8].u_ram.en_i,
      u_left_lines.g_row[7].u_ram.en_i,
      u_left_lines.g_row[6].u_ram.en_i,
      u_left_lines.g_row[5].u_ram.en_i,
      u_left_lines.g_row[4].u_ram.en_i,
      u_left_lines.g_row[3].u_ram.en_i,
      u_left_lines.g_row[2].u_ram.en_i,
      u_left_lines.g_row[1].u_ram.en_i,
      u_left_lines.g_row[0].u_ram.en_i
    }),
    .right_enable({
      u_right_lines.g_row[9].u_ram.en_i,
      u_right_lines.g_row[8].u_ram.en_i,
      u_right_lines.g_row[7].u_ram.en_i,
      u_right_lines.g_row[6].u_ram.en_i,
      u_right_lines.g_row[5].u_ram.en_i,
      u_right_lines.g_row[4].u_ram.en_i,
      u_right_lines.g_row[3].u_ram.en_i,
      u_right_lines.g_row[2].u_ram.en_i,
      u_right_lines.g_row[1].u_ram.en_i,
      u_right_lines.g_row[0].u_ram.en_i
    }),
    .left_write(Rows'(u_left_lines.write_q) << u_left_lines.write_slot_q),
    .right_write(Rows'(u_right_lines.write_q) << u_right_lines.write_slot_q),
    .shift_valid(shift_valid),
    .left_window(u_left_window.window),
    .right_window(u_right_window.window),
    .census_valid(census_valid),
    .left_a(left_a),
    .left_b(left_b),
    .right_a(right_a),
    .right_b(right_b),
    .admit(u_head.admit),
    .a_pending(u_head.a_pending),
    .b_next_valid(u_head.b_next_valid),
    .step_a({u_head.step_a, u_head.step_a_top}),
    .step_b(u_head.step_b),
    .step_active(u_head.step_active),
    .step_half_b(u_head.step_half_b),
    .step_b_valid(u_head.step_b_valid),
    .slot_valid(u_head.slot_valid),
    .out_valid(out.valid),
    .out_word(out.word)
);
