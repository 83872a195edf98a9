// =============================================================================
// sgof_sgm_select_right_power_chk.sv : right minima operand hold assertions
// =============================================================================

module sgof_sgm_select_right_power_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned UpdateW = 200,
    parameter int unsigned EntryW  = 17,
    parameter int unsigned WriteW  = 300,
    parameter int unsigned BankW   = 160
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               valid,
    input logic               update_valid_q,
    input logic               write_valid_q,
    input logic [UpdateW-1:0] update_q,
    input logic [ EntryW-1:0] carry_q,
    input logic [ WriteW-1:0] write_q,
    input logic [  BankW-1:0] bank_q
);

  a_update_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid |=> $stable(update_q))
  else $error("minima update operands loaded without a valid slot");

  a_carry_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !update_valid_q |=> $stable(
      carry_q
  ) && $stable(
      write_q
  ))
  else $error("minima write operands loaded without a valid slot");

  a_bank_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_valid_q |=> $stable(bank_q))
  else $error("bank operands loaded without a valid slot");

endmodule

bind sgof_sgm_select_right sgof_sgm_select_right_power_chk #(
    .UpdateW($bits({update_tag_q, update_seq_q, update_sum_q})),
    .EntryW($bits(carry_q)),
    .WriteW($bits(
        {
          write_word_q,
          write_row_b_q,
          write_group_q,
          write_last_q,
          write_last_col_q,
          write_base_q,
          write_reach_q,
          write_final_q
        }
    )),
    .BankW($bits({bank_addr_q, bank_data_q, row_b_q, final_seq_q}))
) u_sgof_sgm_select_right_power_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid(valid_i),
    .update_valid_q(update_valid_q),
    .write_valid_q(write_valid_q),
    .update_q({update_tag_q, update_seq_q, update_sum_q}),
    .carry_q(carry_q),
    .write_q({
      write_word_q,
      write_row_b_q,
      write_group_q,
      write_last_q,
      write_last_col_q,
      write_base_q,
      write_reach_q,
      write_final_q
    }),
    .bank_q({bank_addr_q, bank_data_q, row_b_q, final_seq_q})
);
