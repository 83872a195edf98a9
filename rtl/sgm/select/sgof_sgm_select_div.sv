// =============================================================================
// sgof_sgm_select_div.sv : subpixel offset by shift-subtract division
// =============================================================================

// At the first and last disparity the divider is given num 0 and den 1, so it
// runs on defined operands and returns a zero offset.
module sgof_sgm_select_div
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter  int unsigned SeqW  = 9,
    localparam int unsigned QuotW = 5   // q from 0 to 16
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic [DispW-1:0] ndisp_i,

    // Pixel result of the minimum
    input logic                valid_i,
    input logic                row_b_i,
    input logic [    DimW-1:0] x_i,
    input logic [    SeqW-1:0] seq_i,
    input logic [DispIdxW-1:0] disp_i,
    input logic [    SumW-1:0] below_i,
    input logic [    SumW-1:0] best_i,
    input logic [    SumW-1:0] above_i,

    // Left result
    output logic                valid_o,
    output logic                row_b_o,
    output logic [    SeqW-1:0] seq_o,
    output logic [DispIdxW-1:0] disp_o,
    output logic                negative_o,
    output logic [SubFracW-1:0] magnitude_o,
    output logic                beyond_o      // d* > x, no right pixel to match
);

  localparam int unsigned DenW = SumW + 1;
  localparam int unsigned RemW = SumW + 2;

  typedef struct packed {
    logic                row_b;
    logic [SeqW-1:0]     seq;
    logic [DispIdxW-1:0] disp;
    logic                beyond;
  } pixel_t;

  logic               diff_valid_q;
  pixel_t             diff_pixel_q;
  logic               edge_q;
  logic   [ SumW-1:0] rise_below_q;
  logic   [ SumW-1:0] rise_above_q;

  logic   [   SumW:0] num_pos;
  logic   [   SumW:0] num_neg;

  logic               start_valid_q;
  pixel_t             start_pixel_q;
  logic               negative_q;
  logic   [ DenW-1:0] den_q;
  logic   [ RemW-1:0] num_abs_q;

  logic               step_valid_q  [QuotW];
  pixel_t             step_pixel_q  [QuotW];
  logic               step_neg_q    [QuotW];
  logic   [ DenW-1:0] step_den_q    [QuotW];
  logic   [ RemW-1:0] step_rem_q    [QuotW];
  logic   [QuotW-1:0] step_quot_q   [QuotW];

  // ---------------------------------------------------------------------------
  // Rises either side of the minimum
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      diff_pixel_q.row_b  <= row_b_i;
      diff_pixel_q.seq    <= seq_i;
      diff_pixel_q.disp   <= disp_i;
      diff_pixel_q.beyond <= DimW'(disp_i) > x_i;
      edge_q              <= (disp_i == '0) || (DispW'(disp_i) == ndisp_i - DispW'(1));
      rise_below_q        <= below_i - best_i;
      rise_above_q        <= above_i - best_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Denominator and numerator magnitude
  // ---------------------------------------------------------------------------
  assign num_pos = {1'b0, rise_below_q} - {1'b0, rise_above_q};
  assign num_neg = {1'b0, rise_above_q} - {1'b0, rise_below_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= diff_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      start_pixel_q <= diff_pixel_q;
      negative_q    <= num_pos[SumW];
      if (edge_q) begin
        den_q     <= DenW'(1);
        num_abs_q <= '0;
      end else begin
        den_q     <= DenW'(rise_below_q) + DenW'(rise_above_q);
        num_abs_q <= RemW'(num_pos[SumW] ? num_neg : num_pos);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quotient bits, most significant first
  // ---------------------------------------------------------------------------
  // The first step compares the numerator unshifted, which gives the bit of
  // weight 16 because |num| never exceeds den.
  for (genvar step = 0; step < QuotW; step++) begin : g_step
    logic               in_valid;
    pixel_t             in_pixel;
    logic               in_neg;
    logic   [ DenW-1:0] in_den;
    logic   [ RemW-1:0] in_rem;
    logic   [QuotW-1:0] in_quot;
    logic   [ RemW-1:0] shifted;
    logic   [   RemW:0] trial;

    if (step == 0) begin : g_head
      assign in_valid = start_valid_q;
      assign in_pixel = start_pixel_q;
      assign in_neg   = negative_q;
      assign in_den   = den_q;
      assign in_rem   = num_abs_q;
      assign in_quot  = '0;
      assign shifted  = in_rem;
    end else begin : g_body
      assign in_valid = step_valid_q[step-1];
      assign in_pixel = step_pixel_q[step-1];
      assign in_neg   = step_neg_q[step-1];
      assign in_den   = step_den_q[step-1];
      assign in_rem   = step_rem_q[step-1];
      assign in_quot  = step_quot_q[step-1];
      assign shifted  = in_rem << 1;
    end

    assign trial = {1'b0, shifted} - (RemW + 1)'(in_den);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        step_valid_q[step] <= 1'b0;
      end else begin
        step_valid_q[step] <= in_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid) begin
        step_pixel_q[step] <= in_pixel;
        step_neg_q[step]   <= in_neg;
        step_den_q[step]   <= in_den;
        step_rem_q[step]   <= trial[RemW] ? shifted : trial[RemW-1:0];
        step_quot_q[step]  <= in_quot | (QuotW'(!trial[RemW]) << (QuotW - 1 - step));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounded offset
  // ---------------------------------------------------------------------------
  assign valid_o     = step_valid_q[QuotW-1];
  assign row_b_o     = step_pixel_q[QuotW-1].row_b;
  assign seq_o       = step_pixel_q[QuotW-1].seq;
  assign disp_o      = step_pixel_q[QuotW-1].disp;
  assign beyond_o    = step_pixel_q[QuotW-1].beyond;
  assign negative_o  = step_neg_q[QuotW-1];

  // floor((q + 1) / 2) as q / 2 plus the low bit of q
  assign magnitude_o = step_quot_q[QuotW-1][QuotW-1:1] + SubFracW'(step_quot_q[QuotW-1][0]);

endmodule
