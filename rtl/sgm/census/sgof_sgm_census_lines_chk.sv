// =============================================================================
// sgof_sgm_census_lines_chk.sv : line buffer RAM and input stream assertions
// =============================================================================

module sgof_sgm_census_lines_chk
  import sgof_pkg::*;
#(
    parameter int unsigned Rows  = 10,
    parameter int unsigned SlotW = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             running,
    input logic [ DimW-1:0] col,
    input logic [ DimW-1:0] row,
    input logic [ DimW-1:0] last_col,
    input logic [ DimW-1:0] last_row,
    input logic             in_valid,
    input logic             in_ready,
    input logic             in_eol,
    input logic             in_eof,
    input logic [ElemW-1:0] in_data,
    input logic [ Rows-1:0] read,
    input logic             write,
    input logic [SlotW-1:0] write_slot
);

  // Single-port row RAMs
  a_read_write_one_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !read[write_slot])
  else $error("line RAM %0d read and written in one clock", write_slot);

  a_write_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> (32'(write_slot) < Rows));

  // Stream framing
  a_ready_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready |-> running);

  a_byte_elements :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid && in_ready |-> (in_data[ElemW-1:PixW] == '0));

  a_eol_at_row_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid && in_ready |-> (in_eol == (col == last_col)))
  else $error("eol does not match the frame width at column %0d", col);

  a_eof_at_frame_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid && in_ready |-> (in_eof == ((col == last_col) && (row == last_row))))
  else $error("eof does not match the frame size at row %0d", row);

endmodule

bind sgof_sgm_census_lines sgof_sgm_census_lines_chk #(
    .Rows (Rows),
    .SlotW(SlotW)
) u_sgof_sgm_census_lines_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .running   (running),
    .col       (col),
    .row       (row),
    .last_col  (last_col_i),
    .last_row  (last_row_i),
    .in_valid  (in.valid),
    .in_ready  (in.ready),
    .in_eol    (in.eol),
    .in_eof    (in.eof),
    .in_data   (in.data),
    .read      (read_i),
    .write     (write_q),
    .write_slot(write_slot_q)
);
