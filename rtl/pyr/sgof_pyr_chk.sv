// =============================================================================
// sgof_pyr_chk.sv : pyramid stream, credit and count assertions
// =============================================================================

module sgof_pyr_chk
  import sgof_pkg::*;
#(
    parameter  int unsigned PYR_LEVELS = DefaultPyrLevels,
    localparam int unsigned Channels   = MaxLevels - 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          pass_start,
    input logic                          pass_flush,
    input logic                          pyr_pass,
    input logic [         2:0]           builds,
    input logic [  Channels:0][DimW-1:0] level_width,
    input logic [  Channels:0][DimW-1:0] level_height,
    input logic                          src_valid,
    input logic                          src_ready,
    input logic                          src_eol,
    input logic                          src_eof,
    input logic [Channels-1:0]           lvl_valid,
    input logic [Channels-1:0]           lvl_ready,
    input logic [Channels-1:0]           lvl_credit_ret,
    input logic                          busy
);

  localparam int unsigned CountW = 2 * DimW;

  // ---------------------------------------------------------------------------
  // Pass tracking
  // ---------------------------------------------------------------------------
  logic            active;
  logic            busy_q;
  logic [DimW-1:0] in_x;
  logic [DimW-1:0] in_y;
  logic            src_take;
  logic            row_last;

  assign src_take = src_valid && src_ready;
  assign row_last = (in_x == level_width[0] - DimW'(1'b1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_flush) begin
      active <= 1'b0;
    end else if (pass_start) begin
      active <= pyr_pass && (builds != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start || pass_flush) begin
      in_x <= '0;
      in_y <= '0;
    end else if (src_take) begin
      in_x <= row_last ? '0 : in_x + DimW'(1'b1);
      in_y <= row_last ? in_y + DimW'(1'b1) : in_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Enables outside a pyramid pass
  // ---------------------------------------------------------------------------
  a_idle_other_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pyr_pass |-> !src_ready && (lvl_valid == '0) && !busy);

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_flush |=> (lvl_valid == '0) && !busy);

  // ---------------------------------------------------------------------------
  // Input frame shape
  // ---------------------------------------------------------------------------
  a_src_eol :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
      src_take |-> (src_eol == row_last));

  a_src_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
      src_take |-> (src_eof == (row_last && (in_y == level_height[0] - DimW'(1'b1)))));

  a_src_whole_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
      active && busy_q && !busy |-> (in_y == level_height[0]) && (in_x == '0));

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level < Channels; level++) begin : g_channel
    logic [CreditW-1:0] credits;
    logic [ CountW-1:0] sent;
    logic [ CountW-1:0] expected;

    assign expected = ((level < PYR_LEVELS - 1) && (level < int'(builds)))
        ? CountW'(level_width[level+1]) * CountW'(level_height[level+1]) : '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start || pass_flush) begin
        credits <= CreditW'(WrCredits);
        sent    <= '0;
      end else begin
        credits <= credits - CreditW'(lvl_valid[level]) + CreditW'(lvl_credit_ret[level]);
        sent    <= sent + CountW'(lvl_valid[level]);
      end
    end

    a_credit_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
        lvl_valid[level] |-> (credits != '0));

    a_no_overrun :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lvl_valid[level] |-> lvl_ready[level]);

    a_credit_surplus :
    assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
        active && lvl_credit_ret[level] |-> (credits < CreditW'(WrCredits)));

    a_count_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
        active |-> (sent <= expected));

    a_count_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
        active && busy_q && !busy |-> (sent == expected));
  end

endmodule

bind sgof_pyr sgof_pyr_chk #(.PYR_LEVELS(PYR_LEVELS)) u_sgof_pyr_chk (.*);
