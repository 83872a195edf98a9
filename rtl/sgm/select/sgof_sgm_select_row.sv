// =============================================================================
// sgof_sgm_select_row.sv : left result delay and left-right check
// =============================================================================

// Left results and final right disparities are kept by their pixel number in
// the row sequence. A word leaves once its left result is stored and its own
// right pixel is final, because every right pixel it can match lies at or
// before it. The right banks hold two NDISP windows, so the last pixels of a
// row can still read the row's final entries while the row end writes its
// remaining right pixels in one burst.
module sgof_sgm_select_row
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter  int unsigned MAX_DISP  = SgmDefaultMaxDisp,
    parameter  int unsigned SeqW      = 9,
    localparam int unsigned RightW    = $clog2(2 * MAX_DISP),
    localparam int unsigned BankAddrW = RightW - LaneW
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              flush_i,
    input logic              lr_en_i,
    input logic [LrMaxW-1:0] lr_max_i,

    // Left result
    input logic                left_valid_i,
    input logic [    SeqW-1:0] left_seq_i,
    input logic [DispIdxW-1:0] left_disp_i,
    input logic                left_negative_i,
    input logic [SubFracW-1:0] left_magnitude_i,
    input logic                left_beyond_i,

    // Final right disparities
    input logic [Lanes-1:0]                bank_we_i,
    input logic [Lanes-1:0][BankAddrW-1:0] bank_addr_i,
    input logic [Lanes-1:0][ DispIdxW-1:0] bank_data_i,
    input logic                            final_valid_i,
    input logic [ SeqW-1:0]                final_seq_i,

    sgof_wr_if.src out
);

  localparam int unsigned LeftW = $clog2(MAX_DISP);
  localparam int unsigned WordW = DispIdxW + SubFracW;  // 16 d* + off, at most 2032

  typedef struct packed {
    logic [DispIdxW-1:0] disp;
    logic                negative;
    logic [SubFracW-1:0] magnitude;
    logic                beyond;
  } left_t;

  left_t                left_word;
  left_t                left_read;
  logic  [    SeqW-1:0] stored_q;
  logic  [    SeqW-1:0] final_q;
  logic  [    SeqW-1:0] emit_q;
  logic                 emit;

  logic                 fetch_valid_q;
  logic  [    SeqW-1:0] fetch_seq_q;
  logic  [   WordW-1:0] fetch_base;
  logic  [   WordW-1:0] fetch_word;
  logic  [    SeqW-1:0] match_seq;
  logic  [   LaneW-1:0] match_bank;

  logic                 match_valid_q;
  logic  [DispIdxW-1:0] match_disp_q;
  logic  [   WordW-1:0] match_word_q;
  logic                 match_beyond_q;
  logic  [   LaneW-1:0] match_bank_q;
  logic  [   Lanes-1:0] bank_re;
  logic  [DispIdxW-1:0] bank_rdata     [Lanes];

  logic                 check_valid_q;
  logic  [  DispIdxW:0] check_diff_q;
  logic  [   WordW-1:0] check_word_q;
  logic                 check_beyond_q;
  logic  [  DispIdxW:0] diff_abs;
  logic                 mismatch;

  logic                 out_valid_q;
  logic  [OutWordW-1:0] out_word_q;

  // ---------------------------------------------------------------------------
  // Sequence counters
  // ---------------------------------------------------------------------------
  assign emit = (emit_q != final_q) && (emit_q != stored_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stored_q <= '0;
      final_q  <= '0;
      emit_q   <= '0;
    end else begin
      if (left_valid_i) begin
        stored_q <= left_seq_i + SeqW'(1);
      end
      if (final_valid_i) begin
        final_q <= final_seq_i;
      end
      if (emit) begin
        emit_q <= emit_q + SeqW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Left result delay
  // ---------------------------------------------------------------------------
  assign left_word = '{
          disp: left_disp_i,
          negative: left_negative_i,
          magnitude: left_magnitude_i,
          beyond: left_beyond_i
      };

  sgof_ram_1r1w #(
      .Depth(MAX_DISP),
      .Width($bits(left_t))
  ) u_left (
      .clk_i  (clk_i),
      .we_i   (left_valid_i),
      .waddr_i(left_seq_i[LeftW-1:0]),
      .wdata_i(left_word),
      .re_i   (emit),
      .raddr_i(emit_q[LeftW-1:0]),
      .rdata_o(left_read)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      fetch_seq_q <= emit_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Right disparity read
  // ---------------------------------------------------------------------------
  assign match_seq = fetch_seq_q - SeqW'(left_read.disp);
  assign match_bank = match_seq[LaneW-1:0];

  assign fetch_base = {left_read.disp, SubFracW'(0)};
  assign fetch_word = left_read.negative ? fetch_base - WordW'(left_read.magnitude)
                                         : fetch_base + WordW'(left_read.magnitude);

  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank
    assign bank_re[bank] = fetch_valid_q && (match_bank == LaneW'(bank));

    sgof_ram_1r1w #(
        .Depth(2 * MAX_DISP / Lanes),
        .Width(DispIdxW)
    ) u_right (
        .clk_i  (clk_i),
        .we_i   (bank_we_i[bank]),
        .waddr_i(bank_addr_i[bank]),
        .wdata_i(bank_data_i[bank]),
        .re_i   (bank_re[bank]),
        .raddr_i(match_seq[RightW-1:LaneW]),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      match_valid_q <= 1'b0;
    end else begin
      match_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      match_disp_q   <= left_read.disp;
      match_beyond_q <= left_read.beyond;
      match_bank_q   <= match_bank;
      match_word_q   <= fetch_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Left-right check
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= match_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (match_valid_q) begin
      check_diff_q   <= {1'b0, match_disp_q} - {1'b0, bank_rdata[match_bank_q]};
      check_word_q   <= match_word_q;
      check_beyond_q <= match_beyond_q;
    end
  end

  assign diff_abs = check_diff_q[DispIdxW] ? -check_diff_q : check_diff_q;
  assign mismatch = lr_en_i && (diff_abs > (DispIdxW + 1)'(lr_max_i));

  // ---------------------------------------------------------------------------
  // Output word
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= check_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      out_word_q <= (check_beyond_q || mismatch) ? InvalidWord : OutWordW'(check_word_q);
    end
  end

  assign out.valid = out_valid_q;
  assign out.data  = ElemW'(out_word_q);

endmodule
