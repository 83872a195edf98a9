// =============================================================================
// sgof_warp_fill.sv : cache fill requests and response writes
// =============================================================================

module sgof_warp_fill
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH = DefaultMaxWidth,
    localparam int unsigned NumLines  = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64,
    localparam int unsigned LineIdxW  = (NumLines > 1) ? $clog2(NumLines) : 1,
    localparam int unsigned BankAddrW = SlotW - 1 + LineIdxW + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        seq_flush_i,
    input  logic        [    AddrW-1:0] i2_base_i,
    input  logic        [    AddrW-1:0] i2_stride_i,
    input  logic                        push_i,
    input  fill_entry_t                 entry_i,
    output logic                        room_o,
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output logic        [    AddrW-1:0] req_addr_o,
    output logic        [          2:0] req_beats_o,
    input  logic                        rsp_valid_i,
    output logic                        rsp_ready_o,
    input  logic        [ AxiDataW-1:0] rsp_data_i,
    input  logic                        rsp_last_i,
    output logic                        bank_we_o,
    output logic        [ BankSelW-1:0] bank_sel_o,
    output logic        [BankAddrW-1:0] bank_addr_o,
    output logic                        bank_side_o,
    output logic        [  LatPtrW-1:0] side_addr_o,
    output logic        [ AxiDataW-1:0] bank_wdata_o,
    output logic        [ FillSeqW-1:0] fills_done_o
);

  localparam int unsigned HalfW = AddrW / 2;
  localparam int unsigned LowProductW = DimW + HalfW;

  typedef struct packed {
    logic                side;
    logic [LatPtrW-1:0]  side_slot;
    logic                word_parity;
    logic [LineColW-1:0] line;
    logic [SlotW-1:0]    slot;
  } track_t;

  typedef struct packed {
    logic [2:0]          beats;
    logic [WordColW-1:0] word;
    logic [DimW-1:0]     row;
  } place_t;

  // ---------------------------------------------------------------------------
  // Request and tracking queues
  // ---------------------------------------------------------------------------
  logic   queue_room;
  logic   queue_valid;
  logic   queue_pop;
  place_t queue_in;
  place_t queue_head;
  logic   track_room;
  logic   track_valid;
  logic   track_pop;
  track_t track_in;
  track_t track_head;

  assign room_o               = queue_room && track_room;
  assign queue_in.beats       = entry_i.beats;
  assign queue_in.word        = entry_i.word;
  assign queue_in.row         = entry_i.row;
  assign track_in.side        = entry_i.side;
  assign track_in.side_slot   = entry_i.side_slot;
  assign track_in.word_parity = entry_i.word[0];
  assign track_in.line        = LineColW'(entry_i.word >> 2);
  assign track_in.slot        = entry_i.row[SlotW-1:0];

  sgof_fifo #(
      .Width($bits(place_t)),
      .Depth(FillDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push_i),
      .in_ready_o (queue_room),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    ()
  );

  sgof_fifo #(
      .Width($bits(track_t)),
      .Depth(TrackDepth)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push_i),
      .in_ready_o (track_room),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(track_pop),
      .out_data_o (track_head),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------
  // Address pipeline: base + row * stride + 16 word
  // ---------------------------------------------------------------------------
  // The 12 x 32 product is split into two 12 x 16 halves in one stage and
  // summed over the next two. The last sum goes into the request buffer.
  logic                   addr1_valid;
  logic                   addr2_valid;
  logic                   addr3_valid;
  logic                   addr1_advance;
  logic                   addr2_advance;
  logic                   addr3_advance;
  logic                   req_room;
  logic [       DimW-1:0] addr1_row;
  logic [   WordColW-1:0] addr1_word;
  logic [            2:0] addr1_beats;
  logic [LowProductW-1:0] addr2_low;
  logic [      HalfW-1:0] addr2_high;
  logic [      AddrW-1:0] addr2_offset;
  logic [            2:0] addr2_beats;
  logic [      AddrW-1:0] addr3_row;
  logic [      AddrW-1:0] addr3_line;
  logic [            2:0] addr3_beats;

  assign addr3_advance = !addr3_valid || req_room;
  assign addr2_advance = !addr2_valid || addr3_advance;
  assign addr1_advance = !addr1_valid || addr2_advance;
  assign queue_pop     = queue_valid && addr1_advance;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      addr1_valid <= 1'b0;
      addr2_valid <= 1'b0;
      addr3_valid <= 1'b0;
    end else begin
      if (addr1_advance) begin
        addr1_valid <= queue_valid;
      end
      if (addr2_advance) begin
        addr2_valid <= addr1_valid;
      end
      if (addr3_advance) begin
        addr3_valid <= addr2_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      addr1_row   <= queue_head.row;
      addr1_word  <= queue_head.word;
      addr1_beats <= queue_head.beats;
    end
    if (addr2_advance && addr1_valid) begin
      addr2_low    <= addr1_row * i2_stride_i[HalfW-1:0];
      addr2_high   <= HalfW'(addr1_row * i2_stride_i[AddrW-1:HalfW]);
      addr2_offset <= AddrW'(addr1_word) << WordShift;
      addr2_beats  <= addr1_beats;
    end
    if (addr3_advance && addr2_valid) begin
      addr3_row   <= AddrW'(addr2_low) + {addr2_high, HalfW'(0)};
      addr3_line  <= i2_base_i + addr2_offset;
      addr3_beats <= addr2_beats;
    end
  end

  // ---------------------------------------------------------------------------
  // Request buffer
  // ---------------------------------------------------------------------------
  // The flush input clears the buffer a cycle ahead of the rest of the unit.
  // The DMA leaves its stop in the cycle after the flush, and a request still
  // held here would then be taken into the next pass.
  logic [AddrW-1:0] req_addr;

  assign req_addr = addr3_row + addr3_line;

  sgof_skid #(
      .Width(AddrW + 3)
  ) u_req_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || seq_flush_i),
      .enable_i   (1'b1),
      .in_valid_i (addr3_valid),
      .in_ready_o (req_room),
      .in_data_i  ({addr3_beats, req_addr}),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_data_o ({req_beats_o, req_addr_o})
  );

  // ---------------------------------------------------------------------------
  // Response buffer
  // ---------------------------------------------------------------------------
  // The destination of every fill is reserved at its issue, so the buffer
  // only stalls on a beat that no fill expects.
  logic                beat_valid;
  logic                beat_last;
  logic [AxiDataW-1:0] beat_data;

  sgof_skid #(
      .Width(AxiDataW + 1)
  ) u_rsp_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .enable_i   (1'b1),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (rsp_ready_o),
      .in_data_i  ({rsp_last_i, rsp_data_i}),
      .out_valid_o(beat_valid),
      .out_ready_i(track_valid),
      .out_data_o ({beat_last, beat_data})
  );

  // ---------------------------------------------------------------------------
  // Response beats into the banks
  // ---------------------------------------------------------------------------
  // Beat b of a line fill is word 4 line + b, so its parity picks the bank
  // and b / 2 the half of the line within that bank. The line column takes
  // the top address bits, so the banks hold exactly the lines of MAX_WIDTH.
  // A side fill writes its request's slot in the side bank of the row and
  // word parity.
  logic       beat_fire;
  logic [1:0] beat_index;
  logic       bank_last;

  assign beat_fire = beat_valid && track_valid;
  assign track_pop = beat_fire && beat_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      beat_index   <= '0;
      bank_we_o    <= 1'b0;
      bank_last    <= 1'b0;
      fills_done_o <= '0;
    end else begin
      bank_we_o    <= beat_fire;
      bank_last    <= beat_fire && beat_last;
      fills_done_o <= fills_done_o + FillSeqW'(bank_we_o && bank_last);
      if (beat_fire) begin
        beat_index <= beat_last ? 2'd0 : beat_index + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      bank_sel_o   <= {track_head.slot[0], track_head.word_parity ^ beat_index[0]};
      bank_addr_o  <= {LineIdxW'(track_head.line), track_head.slot[SlotW-1:1], beat_index[1]};
      bank_side_o  <= track_head.side;
      side_addr_o  <= track_head.side_slot;
      bank_wdata_o <= beat_data;
    end
  end

endmodule
