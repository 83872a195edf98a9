// =============================================================================
// sgof_sgm_cost_power_chk.sv : cost operand hold and idle assertions
// =============================================================================

module sgof_sgm_cost_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned Latency = 5,
    parameter int unsigned DiffW   = 768,
    parameter int unsigned ChunksW = 192,
    parameter int unsigned HalvesW = 160,
    parameter int unsigned WindowW = 12288
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         start,
    input logic                         flush,
    input sgm_cfg_t                     cfg,
    input logic                         in_valid,
    input sgm_slot_t                    in_slot,
    input logic           [        1:0] shift,
    input logic           [WindowW-1:0] window,
    input sgm_slot_t                    slot_1,
    input census_t                      left_1,
    input sgm_slot_t                    slot_2,
    input logic           [  DiffW-1:0] diff_2,
    input logic           [  Lanes-1:0] outside_2,
    input sgm_slot_t                    slot_3,
    input logic           [ChunksW-1:0] chunks_3,
    input logic           [  Lanes-1:0] outside_3,
    input sgm_slot_t                    slot_4,
    input logic           [HalvesW-1:0] halves_4,
    input logic           [  Lanes-1:0] outside_4,
    input logic           [Latency-1:0] valid_q,
    input sgm_cost_word_t               out_word
);

  // ---------------------------------------------------------------------------
  // Slot pipe and job end
  // ---------------------------------------------------------------------------
  logic [Latency-1:0] slot_valid;
  logic               open;
  logic [       31:0] slots_in;
  logic [       31:0] slots_total;
  logic               idle;

  assign slots_total = 32'(cfg.width) * 32'(cfg.height) * 32'(cfg.groups);
  assign idle        = !open && (slot_valid == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= {slot_valid[Latency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      open     <= 1'b0;
      slots_in <= '0;
    end else if (start) begin
      open     <= 1'b1;
      slots_in <= '0;
    end else if (in_valid) begin
      slots_in <= slots_in + 32'd1;
      open     <= (slots_in + 32'd1 != slots_total);
    end
  end

  // ---------------------------------------------------------------------------
  // Operand registers hold without a valid slot
  // ---------------------------------------------------------------------------
  a_window_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_valid && in_slot.first) |=> $stable(window))
  else $error("right descriptor window shifts without a group 0 slot");

  a_shift_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift != '0 |-> in_valid && in_slot.first)
  else $error("window shift without a valid group 0 slot");

  a_input_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid |=> $stable(slot_1) && $stable(left_1))
  else $error("input operands loaded without a valid slot");

  a_diff_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[0] |=> $stable(
      slot_2
  ) && $stable(
      diff_2
  ) && $stable(
      outside_2
  ))
  else $error("Hamming difference bits loaded without a valid slot");

  a_chunks_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[1] |=> $stable(
      slot_3
  ) && $stable(
      chunks_3
  ) && $stable(
      outside_3
  ))
  else $error("popcount chunks loaded without a valid slot");

  a_halves_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[2] |=> $stable(
      slot_4
  ) && $stable(
      halves_4
  ) && $stable(
      outside_4
  ))
  else $error("chunk sums loaded without a valid slot");

  a_cost_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_valid[3] |=> $stable(out_word))
  else $error("cost word loaded without a valid slot");

  // ---------------------------------------------------------------------------
  // Idle between jobs
  // ---------------------------------------------------------------------------
  a_idle_no_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle && !start |-> !in_valid && valid_q == '0)
  else $error("cost slot valid while no job is open");

endmodule

bind sgof_sgm_cost sgof_sgm_cost_power_chk #(
    .Latency(Latency),
    .DiffW  ($bits(lane_census_t)),
    .ChunksW($bits(lane_chunks_t)),
    .HalvesW($bits(lane_halves_t)),
    .WindowW($bits(window))
) u_sgof_sgm_cost_power_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start    (ctl.start),
    .flush    (ctl.flush),
    .cfg      (ctl.cfg),
    .in_valid (in.valid),
    .in_slot  (in.word.slot),
    .shift    (shift),
    .window   (window),
    .slot_1   (slot_1),
    .left_1   (left_1),
    .slot_2   (slot_2),
    .diff_2   (diff_2),
    .outside_2(outside_2),
    .slot_3   (slot_3),
    .chunks_3 (chunks_3),
    .outside_3(outside_3),
    .slot_4   (slot_4),
    .halves_4 (halves_4),
    .outside_4(outside_4),
    .valid_q  (valid_q),
    .out_word (out.word)
);
