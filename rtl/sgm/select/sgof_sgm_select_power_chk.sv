// =============================================================================
// sgof_sgm_select_power_chk.sv : select RAM enable and idle assertions
// =============================================================================

module sgof_sgm_select_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned LeftLatency = 11,
    parameter int unsigned SeqW        = 9,
    parameter int unsigned TagW        = 19
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   start,
    input logic                   flush,
    input sgm_cfg_t               cfg,
    input logic                   in_valid,
    input logic                   in_last,
    input logic                   slot_valid_q,
    input logic     [   TagW-1:0] slot_q,
    input logic     [   SeqW-1:0] slot_seq_q,
    input sum_vec_t               slot_sum_q,
    input logic                   left_valid,
    input logic                   minima_re,
    input logic                   minima_we,
    input logic     [        1:0] left_we,
    input logic     [        1:0] left_re,
    input logic     [2*Lanes-1:0] bank_we,
    input logic     [2*Lanes-1:0] bank_re,
    input logic                   even_valid,
    input logic                   odd_valid
);

  // ---------------------------------------------------------------------------
  // Pixel pipe and job end
  // ---------------------------------------------------------------------------
  logic [LeftLatency-1:0] pixel_valid;
  logic                   open;
  logic [           31:0] words_out;
  logic [           31:0] words_total;
  logic                   idle;

  assign words_total = 32'(cfg.width) * 32'(cfg.height);
  assign idle        = !open && !start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      pixel_valid <= '0;
    end else begin
      pixel_valid <= {pixel_valid[LeftLatency-2:0], in_valid && in_last};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      open      <= 1'b0;
      words_out <= '0;
    end else if (start) begin
      open      <= 1'b1;
      words_out <= '0;
    end else if (open) begin
      words_out <= words_out + 32'(even_valid) + 32'(odd_valid);
      open      <= (words_out + 32'(even_valid) + 32'(odd_valid) != words_total);
    end
  end

  a_left_result_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) left_valid == pixel_valid[LeftLatency-1])
  else $error("left result not %0d clocks after the last group of its pixel", LeftLatency);

  // ---------------------------------------------------------------------------
  // Input operands and minima RAM
  // ---------------------------------------------------------------------------
  a_slot_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) ##1 slot_valid_q == $past(in_valid))
  else $error("input slot register valid differs from the input slot");

  a_slot_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid |=> $stable(
      slot_q
  ) && $stable(
      slot_seq_q
  ) && $stable(
      slot_sum_q
  ))
  else $error("input operands loaded without a valid slot");

  a_minima_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) minima_re |-> slot_valid_q)
  else $error("minima RAM read without a valid slot");

  a_minima_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) ##2 minima_we |-> $past(slot_valid_q, 2))
  else $error("minima RAM written without a valid slot");

  // ---------------------------------------------------------------------------
  // Idle between jobs
  // ---------------------------------------------------------------------------
  a_idle_rams :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> !minima_re && !minima_we && (left_we == '0) && (left_re == '0) && (bank_we == '0) &&
          (bank_re == '0))
  else $error("select RAM enabled while no job is open");

  a_idle_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> !in_valid && !slot_valid_q && (pixel_valid == '0) && !even_valid && !odd_valid)
  else $error("select pipeline active while no job is open");

endmodule

bind sgof_sgm_select sgof_sgm_select_power_chk #(
    .SeqW(SeqW),
    .TagW($bits(tag_t))
) u_sgof_sgm_select_power_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start       (ctl.start),
    .flush       (ctl.flush),
    .cfg         (ctl.cfg),
    .in_valid    (in.valid),
    .in_last     (in.word.slot.last),
    .slot_valid_q(slot_valid_q),
    .slot_q      (slot_q),
    .slot_seq_q  (slot_seq_q),
    .slot_sum_q  (slot_sum_q),
    .left_valid  (left_valid),
    .minima_re   (u_right.u_minima.re_i),
    .minima_we   (u_right.u_minima.we_i),
    .left_we     ({u_row_b.u_left.we_i, u_row_a.u_left.we_i}),
    .left_re     ({u_row_b.u_left.re_i, u_row_a.u_left.re_i}),
    .bank_we     ({u_row_b.bank_we_i, u_row_a.bank_we_i}),
    .bank_re     ({u_row_b.bank_re, u_row_a.bank_re}),
    .even_valid  (even_out.valid),
    .odd_valid   (odd_out.valid)
);
