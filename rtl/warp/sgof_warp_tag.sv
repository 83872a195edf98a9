// =============================================================================
// sgof_warp_tag.sv : read cache tags, miss issue and request push
// =============================================================================

module sgof_warp_tag
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = DefaultMaxWidth
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic        [DimW-1:0] width_last_i,
    input  logic                   wide_i,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  warp_pos_t              in_pos_i,
    input  logic                   fill_room_i,
    output logic                   fill_push_o,
    output fill_entry_t            fill_entry_o,
    input  logic                   req_room_i,
    output logic                   req_push_o,
    output warp_req_t              req_o,
    input  logic        [SeqW-1:0] retire_count_i
);

  localparam int unsigned NumLines = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64;
  localparam int unsigned Lines = 4;  // two rows x two line columns
  localparam int unsigned LineIdxW = (NumLines > 1) ? $clog2(NumLines) : 1;

  // ---------------------------------------------------------------------------
  // Tag store
  // ---------------------------------------------------------------------------
  // last_use holds the sequence number of the newest request that reads the
  // set. The set is busy while that number lies between the retire and issue
  // counts. A number left stale for 2^16 requests can look busy for one drain
  // of the latency FIFO, which costs time but never data.
  logic                tag_valid   [Slots][NumLines];
  logic [    DimW-1:0] tag_row     [Slots][NumLines];
  logic [    SeqW-1:0] last_use    [Slots][NumLines];

  logic [    SeqW-1:0] issue_count;
  logic [FillSeqW-1:0] fill_count;
  logic [    SeqW-1:0] in_flight;

  assign in_flight = issue_count - retire_count_i;

  // ---------------------------------------------------------------------------
  // Lines of the pixel
  // ---------------------------------------------------------------------------
  logic [    DimW-1:0] xb;
  logic [    DimW-1:0] yb;
  logic [   ByteW-1:0] byte_a;
  logic [   ByteW-1:0] byte_b;
  logic [   ByteW-1:0] byte_last;
  logic [LineColW-1:0] line_a;
  logic [LineColW-1:0] line_b;
  logic                two_cols;

  logic [    DimW-1:0] line_row  [Lines];
  logic [LineColW-1:0] line_col  [Lines];
  logic [LineIdxW-1:0] line_idx  [Lines];
  logic [   SlotW-1:0] line_slot [Lines];
  logic [   Lines-1:0] line_used;
  logic [   Lines-1:0] line_miss;
  logic [   Lines-1:0] line_busy;

  assign xb          = in_pos_i.xa + DimW'(in_pos_i.dx);
  assign yb          = in_pos_i.ya + DimW'(in_pos_i.dy);
  assign byte_a      = wide_i ? {in_pos_i.xa, 1'b0} : {1'b0, in_pos_i.xa};
  assign byte_b      = wide_i ? {xb, 1'b0} : {1'b0, xb};
  assign byte_last   = wide_i ? {width_last_i, 1'b1} : {1'b0, width_last_i};
  assign line_a      = LineColW'(byte_a >> LineShift);
  assign line_b      = LineColW'(byte_b >> LineShift);
  assign two_cols    = (line_a != line_b);

  assign line_row[0] = in_pos_i.ya;
  assign line_row[1] = in_pos_i.ya;
  assign line_row[2] = yb;
  assign line_row[3] = yb;
  assign line_col[0] = line_a;
  assign line_col[1] = line_b;
  assign line_col[2] = line_a;
  assign line_col[3] = line_b;
  assign line_used   = {in_pos_i.dy && two_cols, in_pos_i.dy, two_cols, 1'b1};

  for (genvar line = 0; line < Lines; line++) begin : g_lookup
    logic            set_valid;
    logic [DimW-1:0] set_row;
    logic [SeqW-1:0] set_use;

    assign line_slot[line] = line_row[line][SlotW-1:0];
    assign line_idx[line]  = LineIdxW'(line_col[line]);
    assign set_valid       = tag_valid[line_slot[line]][line_idx[line]];
    assign set_row         = tag_row[line_slot[line]][line_idx[line]];
    assign set_use         = last_use[line_slot[line]][line_idx[line]];
    assign line_miss[line] = line_used[line] && !(set_valid && (set_row == line_row[line]));
    assign line_busy[line] = set_valid && ((set_use - retire_count_i) < in_flight);
  end

  // ---------------------------------------------------------------------------
  // Miss issue, one fill per clock in line order
  // ---------------------------------------------------------------------------
  logic [Lines-1:0] first_miss;
  logic             any_miss;
  logic             more_misses;
  logic             first_busy;
  logic             issue_fill;
  logic [      1:0] fill_line;

  assign first_miss  = line_miss & (~line_miss + Lines'(1));
  assign any_miss    = |line_miss;
  assign more_misses = |(line_miss & ~first_miss);
  assign first_busy  = |(first_miss & line_busy);
  assign issue_fill  = in_valid_i && any_miss && !first_busy && fill_room_i;

  always_comb begin
    fill_line = '0;
    for (int line = Lines - 1; line >= 0; line--) begin
      if (line_miss[line]) begin
        fill_line = 2'(line);
      end
    end
  end

  // The pixel leaves in the cycle its last miss is issued.
  assign req_push_o = in_valid_i && req_room_i && (!any_miss || (issue_fill && !more_misses));
  assign in_ready_o = req_push_o;

  // Beats stop at the row end
  assign fill_push_o = issue_fill;
  assign fill_entry_o.row = line_row[fill_line];
  assign fill_entry_o.line = line_col[fill_line];
  assign fill_entry_o.beats = (line_col[fill_line] == LineColW'(byte_last >> LineShift))
                            ? 3'({1'b0, byte_last[5:4]} + 3'd1) : 3'd4;

  // ---------------------------------------------------------------------------
  // Request record
  // ---------------------------------------------------------------------------
  assign req_o.need = fill_count + FillSeqW'(issue_fill);
  assign req_o.w = in_pos_i.w;
  assign req_o.fy = in_pos_i.fy;
  assign req_o.fx = in_pos_i.fx;
  assign req_o.wide = wide_i;
  assign req_o.yb_slot = yb[SlotW-1:0];
  assign req_o.ya_slot = in_pos_i.ya[SlotW-1:0];
  assign req_o.xb = byte_b;
  assign req_o.xa = byte_a;

  // ---------------------------------------------------------------------------
  // Counters and tag updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      issue_count <= '0;
      fill_count  <= '0;
    end else begin
      issue_count <= issue_count + SeqW'(req_push_o);
      fill_count  <= fill_count + FillSeqW'(issue_fill);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      tag_valid <= '{default: '0};
    end else if (issue_fill) begin
      tag_valid[line_slot[fill_line]][line_idx[fill_line]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fill) begin
      tag_row[line_slot[fill_line]][line_idx[fill_line]] <= line_row[fill_line];
    end
  end

  // The used lines of one pixel always fall in distinct sets.
  always_ff @(posedge clk_i) begin
    for (int line = 0; line < Lines; line++) begin
      if (req_push_o && line_used[line]) begin
        last_use[line_slot[line]][line_idx[line]] <= issue_count;
      end
    end
  end

endmodule
