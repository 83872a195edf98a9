// =============================================================================
// sgof_iter_delay.sv : beat delay line in a paired-word RAM
// =============================================================================

// Even beats read and odd beats write one word holding two consecutive
// elements. For an odd delay the even read fetches the pair one beat early, so
// the element of the even beat comes from the word read before.
//
// With Cascade set, each element also stores the element that left the line on
// the same beat, so item_o carries the item delayed once (low half) and twice
// (high half).
module sgof_iter_delay #(
    parameter  int unsigned ItemW   = 64,
    parameter  int unsigned Depth   = 512,
    parameter  bit          Cascade = 1'b0,
    localparam int unsigned ElemW   = Cascade ? 2 * ItemW : ItemW,
    localparam int unsigned WordW   = 2 * ElemW,
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [AddrW-1:0] last_addr_i,  // ring length in words, minus one
    input  logic             odd_delay_i,
    input  logic             valid_i,
    input  logic             odd_beat_i,
    input  logic [ItemW-1:0] item_i,
    output logic             ram_en_o,
    output logic [ElemW-1:0] item_o        // the cycle after valid_i
);

  logic [AddrW-1:0] ptr_q;
  logic             read_pending_q;
  logic             odd_beat_q;
  logic [WordW-1:0] rdata;
  logic [WordW-1:0] wdata;
  logic [WordW-1:0] word_q;
  logic [ElemW-1:0] prev_high_q;
  logic [ItemW-1:0] item_prev_q;
  logic [WordW-1:0] word_now;
  logic [ElemW-1:0] prev_high;
  logic [ElemW-1:0] out_even;
  logic [ElemW-1:0] out_odd;

  // ---------------------------------------------------------------------------
  // Ring pointer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      ptr_q          <= '0;
      read_pending_q <= 1'b0;
      odd_beat_q     <= 1'b0;
    end else begin
      read_pending_q <= valid_i && !odd_beat_i;
      if (valid_i) begin
        odd_beat_q <= odd_beat_i;
      end
      if (valid_i && odd_beat_i) begin
        ptr_q <= (ptr_q == last_addr_i) ? '0 : ptr_q + AddrW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read word capture
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      word_q      <= rdata;
      prev_high_q <= word_q[WordW-1:ElemW];
    end
    if (valid_i && !odd_beat_i) begin
      item_prev_q <= item_i;
    end
  end

  assign word_now  = read_pending_q ? rdata : word_q;
  assign prev_high = read_pending_q ? word_q[WordW-1:ElemW] : prev_high_q;
  assign out_even  = odd_delay_i ? prev_high : word_now[ElemW-1:0];
  assign out_odd   = odd_delay_i ? word_now[ElemW-1:0] : word_now[WordW-1:ElemW];
  assign item_o    = odd_beat_q ? out_odd : out_even;

  // ---------------------------------------------------------------------------
  // Write word
  // ---------------------------------------------------------------------------
  if (Cascade) begin : g_cascade
    assign wdata = {out_odd[ItemW-1:0], item_i, out_even[ItemW-1:0], item_prev_q};
  end else begin : g_single
    assign wdata = {item_i, item_prev_q};
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  assign ram_en_o = valid_i;

  sgof_ram_sp #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (valid_i),
      .we_i   (odd_beat_i),
      .addr_i (ptr_q),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

endmodule
