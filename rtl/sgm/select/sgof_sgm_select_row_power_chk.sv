// =============================================================================
// sgof_sgm_select_row_power_chk.sv : row delay RAM and check operand assertions
// =============================================================================

module sgof_sgm_select_row_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned SeqW  = 9,
    parameter int unsigned WordW = 11
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush,
    input logic                emit,
    input logic [    SeqW-1:0] emit_q,
    input logic [    SeqW-1:0] stored_q,
    input logic [    SeqW-1:0] final_q,
    input logic                left_re,
    input logic                fetch_valid_q,
    input logic [    SeqW-1:0] fetch_seq_q,
    input logic [   Lanes-1:0] bank_re,
    input logic                match_valid_q,
    input logic [DispIdxW-1:0] match_disp_q,
    input logic [   WordW-1:0] match_word_q,
    input logic                match_beyond_q,
    input logic [   LaneW-1:0] match_bank_q,
    input logic                check_valid_q,
    input logic [  DispIdxW:0] check_diff_q,
    input logic [   WordW-1:0] check_word_q,
    input logic                check_beyond_q,
    input logic [OutWordW-1:0] out_word_q
);

  // ---------------------------------------------------------------------------
  // Left result RAM and right banks
  // ---------------------------------------------------------------------------
  a_left_read_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) left_re |-> (emit_q != stored_q) && (emit_q != final_q))
  else $error("left result RAM read with no stored word to emit");

  a_bank_read_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_re != '0 |-> fetch_valid_q && $onehot(bank_re))
  else $error("right bank read without a fetched word");

  a_fetch_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) ##1 fetch_valid_q == $past(left_re))
  else $error("fetch valid differs from the left result read");

  // ---------------------------------------------------------------------------
  // Operands of the check and the word
  // ---------------------------------------------------------------------------
  a_fetch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !emit |=> $stable(fetch_seq_q))
  else $error("fetch number loaded without an emitted word");

  a_match_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fetch_valid_q |=> $stable(
      match_disp_q
  ) && $stable(
      match_word_q
  ) && $stable(
      match_beyond_q
  ) && $stable(
      match_bank_q
  ))
  else $error("match operands loaded without a fetched word");

  a_check_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !match_valid_q |=> $stable(
      check_diff_q
  ) && $stable(
      check_word_q
  ) && $stable(
      check_beyond_q
  ))
  else $error("left-right difference loaded without a matched word");

  a_word_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !check_valid_q |=> $stable(out_word_q))
  else $error("output word loaded without a checked word");

endmodule

bind sgof_sgm_select_row sgof_sgm_select_row_power_chk #(
    .SeqW (SeqW),
    .WordW(WordW)
) u_sgof_sgm_select_row_power_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush         (flush_i),
    .emit          (emit),
    .emit_q        (emit_q),
    .stored_q      (stored_q),
    .final_q       (final_q),
    .left_re       (u_left.re_i),
    .fetch_valid_q (fetch_valid_q),
    .fetch_seq_q   (fetch_seq_q),
    .bank_re       (bank_re),
    .match_valid_q (match_valid_q),
    .match_disp_q  (match_disp_q),
    .match_word_q  (match_word_q),
    .match_beyond_q(match_beyond_q),
    .match_bank_q  (match_bank_q),
    .check_valid_q (check_valid_q),
    .check_diff_q  (check_diff_q),
    .check_word_q  (check_word_q),
    .check_beyond_q(check_beyond_q),
    .out_word_q    (out_word_q)
);
