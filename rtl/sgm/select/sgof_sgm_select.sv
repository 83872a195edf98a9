// =============================================================================
// sgof_sgm_select.sv : disparity selection and left-right check
// =============================================================================

module sgof_sgm_select
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_DISP = SgmDefaultMaxDisp
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_sgm_ctl_if.unit ctl,
    sgof_sgm_sum_if.dst  in,
    sgof_wr_if.src       even_out,
    sgof_wr_if.src       odd_out
);

  // Pixel numbers wrap at twice the depth of the right banks, which keeps
  // every difference the unit compares unambiguous
  localparam int unsigned SeqW = $clog2(2 * MAX_DISP) + 1;
  localparam int unsigned RightW = $clog2(2 * MAX_DISP);
  localparam int unsigned BankAddrW = RightW - LaneW;
  localparam int unsigned RowA = 0;
  localparam int unsigned RowB = 1;

  typedef struct packed {
    logic              row_b;
    logic [DimW-1:0]   x;
    logic [GroupW-1:0] group;
    logic              first;
    logic              last;
    logic              last_col;
  } tag_t;

  logic                                   clear;
  logic     [    SeqW-1:0]                pixel_q        [2];

  logic                                   slot_valid_q;
  tag_t                                   slot_q;
  logic     [    SeqW-1:0]                slot_seq_q;
  sum_vec_t                               slot_sum_q;

  logic                                   min_valid;
  logic                                   min_row_b;
  logic     [    DimW-1:0]                min_x;
  logic     [    SeqW-1:0]                min_seq;
  logic     [DispIdxW-1:0]                min_disp;
  logic     [    SumW-1:0]                min_below;
  logic     [    SumW-1:0]                min_best;
  logic     [    SumW-1:0]                min_above;

  logic                                   left_valid;
  logic                                   left_row_b;
  logic     [    SeqW-1:0]                left_seq;
  logic     [DispIdxW-1:0]                left_disp;
  logic                                   left_negative;
  logic     [SubFracW-1:0]                left_magnitude;
  logic                                   left_beyond;

  logic                                   right_row_b;
  logic     [   Lanes-1:0]                right_we;
  logic     [   Lanes-1:0][BankAddrW-1:0] right_addr;
  logic     [   Lanes-1:0][ DispIdxW-1:0] right_data;
  logic                                   final_valid;
  logic     [    SeqW-1:0]                final_seq;

  assign clear = ctl.start || ctl.flush;

  // ---------------------------------------------------------------------------
  // Input slot and pixel numbers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctl.flush) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= in.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in.valid) begin
      slot_q <= '{
          row_b: in.word.slot.row_b,
          x: in.word.slot.x,
          group: in.word.slot.group,
          first: in.word.slot.first,
          last: in.word.slot.last,
          last_col: in.word.slot.last_col
      };
      slot_seq_q <= pixel_q[in.word.slot.row_b];
      slot_sum_q <= in.word.sum;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      pixel_q[RowA] <= '0;
      pixel_q[RowB] <= '0;
    end else if (in.valid && in.word.slot.last) begin
      pixel_q[in.word.slot.row_b] <= pixel_q[in.word.slot.row_b] + SeqW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Left disparity
  // ---------------------------------------------------------------------------
  sgof_sgm_select_min #(
      .SeqW(SeqW)
  ) u_min (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(ctl.flush),
      .valid_i(slot_valid_q),
      .row_b_i(slot_q.row_b),
      .x_i    (slot_q.x),
      .group_i(slot_q.group),
      .first_i(slot_q.first),
      .last_i (slot_q.last),
      .seq_i  (slot_seq_q),
      .sum_i  (slot_sum_q),
      .valid_o(min_valid),
      .row_b_o(min_row_b),
      .x_o    (min_x),
      .seq_o  (min_seq),
      .disp_o (min_disp),
      .below_o(min_below),
      .best_o (min_best),
      .above_o(min_above)
  );

  sgof_sgm_select_div #(
      .SeqW(SeqW)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (ctl.flush),
      .ndisp_i    (ctl.cfg.ndisp),
      .valid_i    (min_valid),
      .row_b_i    (min_row_b),
      .x_i        (min_x),
      .seq_i      (min_seq),
      .disp_i     (min_disp),
      .below_i    (min_below),
      .best_i     (min_best),
      .above_i    (min_above),
      .valid_o    (left_valid),
      .row_b_o    (left_row_b),
      .seq_o      (left_seq),
      .disp_o     (left_disp),
      .negative_o (left_negative),
      .magnitude_o(left_magnitude),
      .beyond_o   (left_beyond)
  );

  // ---------------------------------------------------------------------------
  // Right disparity
  // ---------------------------------------------------------------------------
  sgof_sgm_select_right #(
      .MAX_DISP(MAX_DISP),
      .SeqW    (SeqW)
  ) u_right (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (ctl.flush),
      .ndisp_i      (ctl.cfg.ndisp),
      .valid_i      (slot_valid_q),
      .row_b_i      (slot_q.row_b),
      .x_i          (slot_q.x),
      .group_i      (slot_q.group),
      .first_i      (slot_q.first),
      .last_i       (slot_q.last),
      .last_col_i   (slot_q.last_col),
      .seq_i        (slot_seq_q),
      .sum_i        (slot_sum_q),
      .row_b_o      (right_row_b),
      .bank_we_o    (right_we),
      .bank_addr_o  (right_addr),
      .bank_data_o  (right_data),
      .final_valid_o(final_valid),
      .final_seq_o  (final_seq)
  );

  // ---------------------------------------------------------------------------
  // Delay, check and words of each row
  // ---------------------------------------------------------------------------
  sgof_sgm_select_row #(
      .MAX_DISP(MAX_DISP),
      .SeqW    (SeqW)
  ) u_row_a (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .flush_i         (ctl.flush),
      .lr_en_i         (ctl.cfg.lr_en),
      .lr_max_i        (ctl.cfg.lr_max),
      .left_valid_i    (left_valid && !left_row_b),
      .left_seq_i      (left_seq),
      .left_disp_i     (left_disp),
      .left_negative_i (left_negative),
      .left_magnitude_i(left_magnitude),
      .left_beyond_i   (left_beyond),
      .bank_we_i       (right_row_b ? '0 : right_we),
      .bank_addr_i     (right_addr),
      .bank_data_i     (right_data),
      .final_valid_i   (final_valid && !right_row_b),
      .final_seq_i     (final_seq),
      .out             (even_out)
  );

  sgof_sgm_select_row #(
      .MAX_DISP(MAX_DISP),
      .SeqW    (SeqW)
  ) u_row_b (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .flush_i         (ctl.flush),
      .lr_en_i         (ctl.cfg.lr_en),
      .lr_max_i        (ctl.cfg.lr_max),
      .left_valid_i    (left_valid && left_row_b),
      .left_seq_i      (left_seq),
      .left_disp_i     (left_disp),
      .left_negative_i (left_negative),
      .left_magnitude_i(left_magnitude),
      .left_beyond_i   (left_beyond),
      .bank_we_i       (right_row_b ? right_we : '0),
      .bank_addr_i     (right_addr),
      .bank_data_i     (right_data),
      .final_valid_i   (final_valid && right_row_b),
      .final_seq_i     (final_seq),
      .out             (odd_out)
  );

endmodule
