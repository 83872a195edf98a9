// =============================================================================
// sgof_sgm_census_head.sv : step admission, row B skew and slot output
// =============================================================================

module sgof_sgm_census_head
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic flush_i,

    input logic [   DimW-1:0] last_col_i,
    input logic [   DimW-1:0] last_pair_i,
    input logic               first_pair_b_i,  // from the configuration, valid with start_i
    input logic               last_pair_b_i,
    input logic [GroupsW-1:0] groups_i,

    // Censuses in column order: A left, A right, B left, B right
    input  logic                 column_valid_i,
    input  logic [4*CensusW-1:0] column_i,
    output logic                 column_pop_o,

    input logic even_credit_ret_i,
    input logic odd_credit_ret_i,

    sgof_sgm_census_if.src out
);

  localparam int unsigned SkewW = (Skew > 1) ? $clog2(Skew) : 1;
  localparam int unsigned PendingW = $clog2(Skew + 1);

  typedef struct packed {
    logic [DimW-1:0] x;
    logic            last_col;
    census_t         left;
    census_t         right;
  } pixel_t;

  // ---------------------------------------------------------------------------
  // Column word fields
  // ---------------------------------------------------------------------------
  census_t column_a_left;
  census_t column_a_right;
  census_t column_b_left;
  census_t column_b_right;

  assign {column_a_left, column_a_right, column_b_left, column_b_right} = column_i;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  // A step is admitted in the clock that forms the last slot of the step
  // before it, so steps can follow without a gap.
  logic                  running;
  logic                  a_pending;
  logic   [    DimW-1:0] a_x;
  logic   [    DimW-1:0] a_pair;
  logic                  a_has_b;
  logic                  a_row_end;
  logic   [ CreditW-1:0] even_credits;
  logic   [ CreditW-1:0] odd_credits;
  logic                  skew_valid_q [Skew];
  pixel_t                skew_q       [Skew];
  logic   [   SkewW-1:0] skew_ptr;
  logic   [PendingW-1:0] b_pending;
  logic                  b_next_valid;
  pixel_t                b_next;
  logic                  b_push_valid;
  pixel_t                b_push;
  logic                  a_ready;
  logic                  b_ready;
  logic                  step_ready;
  logic                  step_active;
  logic                  step_half_b;
  logic   [  GroupW-1:0] step_group;
  logic   [  GroupW-1:0] last_group;
  logic                  step_end;
  logic                  admit;

  assign last_group   = GroupW'(groups_i - GroupsW'(1));
  assign step_end     = step_active && step_half_b && (step_group == last_group);
  assign a_row_end    = (a_x == last_col_i);
  assign b_next_valid = skew_valid_q[skew_ptr];
  assign b_next       = skew_q[skew_ptr];
  assign b_push_valid = a_pending && a_has_b;

  assign a_ready      = column_valid_i && (even_credits != '0);
  assign b_ready      = !b_next_valid || (odd_credits != '0);
  assign step_ready   = running && b_ready && (a_pending ? a_ready : b_next_valid);
  assign admit        = step_ready && (!step_active || step_end);

  assign column_pop_o = admit && a_pending;

  assign b_push       = '{x: a_x, last_col: a_row_end, left: column_b_left, right: column_b_right};

  // ---------------------------------------------------------------------------
  // Pixel sequences
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      running   <= 1'b0;
      a_pending <= 1'b0;
      a_x       <= '0;
      a_pair    <= '0;
      a_has_b   <= 1'b0;
      skew_ptr  <= '0;
      b_pending <= '0;
    end else if (start_i) begin
      running   <= 1'b1;
      a_pending <= 1'b1;
      a_x       <= '0;
      a_pair    <= '0;
      a_has_b   <= first_pair_b_i;
      skew_ptr  <= '0;
      b_pending <= '0;
    end else begin
      if (admit) begin
        skew_ptr  <= (skew_ptr == SkewW'(Skew - 1)) ? '0 : skew_ptr + SkewW'(1);
        b_pending <= b_pending + PendingW'(b_push_valid) - PendingW'(b_next_valid);
        if (a_pending) begin
          a_x <= a_row_end ? '0 : a_x + DimW'(1);
          if (a_row_end) begin
            a_pair    <= a_pair + DimW'(1);
            a_has_b   <= (a_pair + DimW'(1) != last_pair_i) || last_pair_b_i;
            a_pending <= (a_pair != last_pair_i);
          end
        end
      end else if (!a_pending && (b_pending == '0)) begin
        running <= 1'b0;
      end
    end
  end

  // Skew line: the entry read for B is replaced by the B pixel of this column
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      for (int unsigned entry = 0; entry < Skew; entry++) begin
        skew_valid_q[entry] <= 1'b0;
      end
    end else if (admit) begin
      skew_valid_q[skew_ptr] <= b_push_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit && b_push_valid) begin
      skew_q[skew_ptr] <= b_push;
    end
  end

  // ---------------------------------------------------------------------------
  // Write credits
  // ---------------------------------------------------------------------------
  // A flush leaves the counters alone, because the write channels may still
  // return credit for words taken before it. Each job starts from full credit.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      even_credits <= CreditW'(WrCredits);
      odd_credits  <= CreditW'(WrCredits);
    end else begin
      even_credits <= even_credits - CreditW'(admit && a_pending) + CreditW'(even_credit_ret_i);
      odd_credits  <= odd_credits - CreditW'(admit && b_next_valid) + CreditW'(odd_credit_ret_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Step registers
  // ---------------------------------------------------------------------------
  logic   step_a_valid;
  pixel_t step_a;
  logic   step_a_top;
  logic   step_b_valid;
  pixel_t step_b;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      step_a_valid <= 1'b0;
      step_b_valid <= 1'b0;
    end else if (admit) begin
      step_a_valid <= a_pending;
      step_b_valid <= b_next_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit && a_pending) begin
      step_a.x        <= a_x;
      step_a.last_col <= a_row_end;
      step_a.left     <= column_a_left;
      step_a.right    <= column_a_right;
      step_a_top      <= (a_pair == '0);
    end
    if (admit && b_next_valid) begin
      step_b <= b_next;
    end
  end

  // G slots of A, then G slots of B
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      step_active <= 1'b0;
      step_half_b <= 1'b0;
      step_group  <= '0;
    end else if (admit) begin
      step_active <= 1'b1;
      step_half_b <= 1'b0;
      step_group  <= '0;
    end else if (step_active) begin
      if (step_group == last_group) begin
        step_group  <= '0;
        step_half_b <= 1'b1;
        step_active <= !step_half_b;
      end else begin
        step_group <= step_group + GroupW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot output
  // ---------------------------------------------------------------------------
  pixel_t step_pixel;
  logic   slot_valid;

  assign step_pixel = step_half_b ? step_b : step_a;
  assign slot_valid = step_active && (step_half_b ? step_b_valid : step_a_valid);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || start_i) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= slot_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_valid) begin
      out.word.slot.row_b    <= step_half_b;
      out.word.slot.x        <= step_pixel.x;
      out.word.slot.group    <= step_group;
      out.word.slot.first    <= (step_group == '0);
      out.word.slot.last     <= (step_group == last_group);
      out.word.slot.top_row  <= !step_half_b && step_a_top;
      out.word.slot.last_col <= step_pixel.last_col;
      out.word.left          <= step_pixel.left;
      out.word.right         <= step_pixel.right;
    end
  end

endmodule
