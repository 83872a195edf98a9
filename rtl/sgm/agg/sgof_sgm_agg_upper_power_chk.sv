// =============================================================================
// sgof_sgm_agg_upper_power_chk.sv : upper path read, push and hold assertions
// =============================================================================

module sgof_sgm_agg_upper_power_chk
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   read_valid,
    input sgm_slot_t              read_slot,
    input logic                   line_read,
    input logic                   skew_read,
    input logic       [ Stages:1] valid,
    input sgm_slot_t  [ Stages:1] slot,
    input logic                   line_push,
    input logic                   skew_push,
    input path_word_t             word_q,
    input path_vec_t              terms_q,
    input logic       [PathW-1:0] below_q,
    input logic       [PathW-1:0] pixel_min_q,
    input logic       [PathW-1:0] minimum_q,
    input path_vec_t              first_terms_a_q,
    input path_vec_t              first_terms_b_q
);

  // ---------------------------------------------------------------------------
  // Reads and pushes only for valid slots of the row that needs them
  // ---------------------------------------------------------------------------
  a_line_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_read |-> read_valid && !read_slot.row_b && !read_slot.top_row)
  else $error("path RAM read without a valid A slot below the top row");

  a_skew_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skew_read |-> read_valid && read_slot.row_b)
  else $error("skew buffer read without a valid B slot");

  a_line_push_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_push |-> (valid[StageWord] && slot[StageWord].row_b) ||
          (valid[Stages] && slot[Stages].row_b && slot[Stages].last))
  else $error("path RAM word staged without a valid B slot");

  a_skew_push_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skew_push |-> (valid[StageWord] && !slot[StageWord].row_b) ||
          (valid[Stages] && !slot[Stages].row_b && slot[Stages].last))
  else $error("skew buffer word staged without a valid A slot");

  // ---------------------------------------------------------------------------
  // Window of q and first-group terms
  // ---------------------------------------------------------------------------
  a_word_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid[StageRam] |=> $stable(word_q))
  else $error("read word taken without a valid slot");

  a_terms_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid[StageWindow] |=> $stable(
      terms_q
  ) && $stable(
      below_q
  ) && $stable(
      pixel_min_q
  ))
  else $error("terms of q loaded without a valid slot");

  a_minimum_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid[StageTerm] |=> $stable(minimum_q))
  else $error("minimum of q loaded without a valid slot");

  a_first_terms_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid[StageWord] && slot[StageWord].first) |=> $stable(
      first_terms_a_q
  ) && $stable(
      first_terms_b_q
  ))
  else $error("group 0 terms kept without a valid group 0 slot");

endmodule

bind sgof_sgm_agg_upper sgof_sgm_agg_upper_power_chk u_sgof_sgm_agg_upper_power_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .read_valid     (read_valid_i),
    .read_slot      (read_slot_i),
    .line_read      (line_read),
    .skew_read      (skew_read),
    .valid          (valid_i),
    .slot           (slot_i),
    .line_push      (line_push),
    .skew_push      (skew_push),
    .word_q         (word_q),
    .terms_q        (terms_q),
    .below_q        (below_q),
    .pixel_min_q    (pixel_min_q),
    .minimum_q      (minimum_q),
    .first_terms_a_q(first_terms_q[0]),
    .first_terms_b_q(first_terms_q[1])
);
