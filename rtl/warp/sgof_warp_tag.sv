// =============================================================================
// sgof_warp_tag.sv : read cache tags, fill issue and request push
// =============================================================================

module sgof_warp_tag
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = DefaultMaxWidth,
    parameter int unsigned LAT_DEPTH = LatDepth
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic         [DimW-1:0] width_last_i,
    input  logic                    wide_i,
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  warp_pos_t               in_pos_i,
    input  logic                    fill_room_i,
    output logic                    fill_push_o,
    output fill_entry_t             fill_entry_o,
    output logic                    req_push_o,
    output warp_req_t               req_o,
    input  logic                    retire_i,
    input  warp_retire_t            retire_lines_i
);

  localparam int unsigned NumLines = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64;
  localparam int unsigned LineIdxW = (NumLines > 1) ? $clog2(NumLines) : 1;

  localparam int unsigned QueuedW = $clog2(LAT_DEPTH + 1);
  localparam int unsigned SetRefW = $clog2(LAT_DEPTH + 2);  // queued references of one set

  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [LineIdxW-1:0] col;
  } set_t;

  // ===========================================================================
  // Tag store
  // ===========================================================================
  // ref_count holds the number of queued requests that read a set from the
  // cache. A set is refilled only while its count is zero.
  logic                tag_valid   [Slots] [NumLines];
  logic [ RowTagW-1:0] tag_row     [Slots] [NumLines];
  logic [ SetRefW-1:0] ref_count   [Slots] [NumLines];

  // ===========================================================================
  // Lookup of the next pixel
  // ===========================================================================
  logic [   ByteW-1:0] look_byte_a;
  logic [   ByteW-1:0] look_byte_b;
  logic [LineColW-1:0] look_col_a;
  logic [LineColW-1:0] look_col_b;
  logic [    DimW-1:0] look_row    [Lines];
  set_t                look_set    [Lines];
  logic [   Lines-1:0] look_used;
  logic [   Lines-1:0] look_hit;
  logic [   Lines-1:0] look_busy;

  assign look_byte_a = wide_i ? {in_pos_i.xa, 1'b0} : {1'b0, in_pos_i.xa};
  assign look_byte_b = wide_i ? {in_pos_i.xb, 1'b0} : {1'b0, in_pos_i.xb};
  assign look_col_a = LineColW'(look_byte_a >> LineShift);
  assign look_col_b = LineColW'(look_byte_b >> LineShift);
  assign look_used = {
    (in_pos_i.ya != in_pos_i.yb) && (look_col_a != look_col_b),
    in_pos_i.ya != in_pos_i.yb,
    look_col_a != look_col_b,
    1'b1
  };

  for (genvar line = 0; line < Lines; line++) begin : g_lookup
    assign look_row[line] = (line < 2) ? in_pos_i.ya : in_pos_i.yb;
    assign look_set[line].slot = look_row[line][SlotW-1:0];
    assign look_set[line].col = LineIdxW'((line % 2 == 0) ? look_col_a : look_col_b);
    assign look_hit[line]      = tag_valid[look_set[line].slot][look_set[line].col]
                              && (tag_row[look_set[line].slot][look_set[line].col]
                                  == look_row[line][DimW-1:SlotW]);
    assign look_busy[line] = (ref_count[look_set[line].slot][look_set[line].col] != '0);
  end

  // ===========================================================================
  // Decision register
  // ===========================================================================
  // The lookup is registered before it steers the fill and request pushes.
  // It misses the updates of the cycle in which it was taken, which the
  // forward registers below supply on the pixel's first cycle.
  logic                      held_valid;
  logic                      held_fresh;
  flow_word_t                held_w;
  logic       [   FracW-1:0] held_fx;
  logic       [   FracW-1:0] held_fy;
  logic       [   ByteW-1:0] held_byte_a;
  logic       [   ByteW-1:0] held_byte_b;
  logic       [    DimW-1:0] held_row        [Lines];
  set_t                      held_set        [Lines];
  logic       [   Lines-1:0] held_used;
  logic       [   Lines-1:0] held_hit;
  logic       [   Lines-1:0] held_busy;
  logic       [   Lines-1:0] held_done;

  // Updates of the previous cycle
  logic                      fwd_push;
  set_t                      fwd_push_set    [Lines];
  logic       [   Lines-1:0] fwd_push_cached;
  logic                      fwd_alloc;
  set_t                      fwd_alloc_set;
  logic       [ RowTagW-1:0] fwd_alloc_row;

  logic       [   Lines-1:0] hit;
  logic       [   Lines-1:0] busy;
  logic       [   Lines-1:0] pending;
  logic       [   Lines-1:0] first_pending;
  logic       [   Lines-1:0] side;
  logic       [   Lines-1:0] cached;
  logic                      more_pending;
  logic       [         1:0] fill_line;
  logic                      room;
  logic                      issue_fill;
  logic                      issue_side;
  logic                      load;
  logic       [    SeqW-1:0] issue_count;
  logic       [FillSeqW-1:0] fill_count;
  logic       [ QueuedW-1:0] in_flight;
  logic       [ LatPtrW-1:0] side_slot;

  assign side_slot = issue_count[LatPtrW-1:0];

  for (genvar line = 0; line < Lines; line++) begin : g_forward
    logic [Lines-1:0] ref_match;
    logic             alloc_match;

    for (genvar other = 0; other < Lines; other++) begin : g_other
      assign ref_match[other] = fwd_push_cached[other] && (fwd_push_set[other] == held_set[line]);
    end

    assign alloc_match = fwd_alloc && (fwd_alloc_set == held_set[line]);
    assign hit[line]   = (held_fresh && alloc_match)
                       ? (fwd_alloc_row == held_row[line][DimW-1:SlotW]) : held_hit[line];
    assign busy[line] = held_busy[line] || (held_fresh && fwd_push && (|ref_match));
  end

  assign pending       = held_used & ~hit & ~held_done;
  assign first_pending = pending & (~pending + Lines'(1));
  assign more_pending  = |(pending & ~first_pending);
  assign side          = held_used & ~hit & busy;
  assign cached        = held_used & ~side;

  always_comb begin
    fill_line = '0;
    for (int line = Lines - 1; line >= 0; line--) begin
      if (pending[line]) begin
        fill_line = 2'(line);
      end
    end
  end

  // A side fill writes the slot of the request's own FIFO entry, which is free
  // only while fewer than LAT_DEPTH requests are in flight.
  assign room       = (in_flight < QueuedW'(LAT_DEPTH));
  assign issue_fill = held_valid && (|pending) && fill_room_i && room;
  assign issue_side = issue_fill && |(first_pending & busy);
  assign req_push_o = held_valid && room && (!(|pending) || (issue_fill && !more_pending));
  assign load       = !held_valid || req_push_o;
  assign in_ready_o = load;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      held_valid <= 1'b0;
      held_fresh <= 1'b0;
    end else begin
      if (load) begin
        held_valid <= in_valid_i;
      end
      held_fresh <= load && in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && in_valid_i) begin
      held_w      <= in_pos_i.w;
      held_fx     <= in_pos_i.fx;
      held_fy     <= in_pos_i.fy;
      held_byte_a <= look_byte_a;
      held_byte_b <= look_byte_b;
      held_row    <= look_row;
      held_set    <= look_set;
      held_used   <= look_used;
      held_hit    <= look_hit;
      held_busy   <= look_busy;
      held_done   <= '0;
    end else if (held_valid && !load) begin
      held_hit  <= hit;
      held_busy <= busy;
      if (issue_fill) begin
        held_done <= held_done | first_pending;
      end
    end
  end

  // ===========================================================================
  // Fill entry
  // ===========================================================================
  // A side fill reads the words of its line that the pixel needs: the word of
  // xa through the word of xb, or one word when the two columns lie in
  // different lines.
  logic [   ByteW-1:0] byte_last;
  logic [LineColW-1:0] fill_col;
  logic [WordColW-1:0] word_a;
  logic [WordColW-1:0] word_b;
  logic                two_cols;
  logic                last_col;

  assign byte_last = wide_i ? {width_last_i, 1'b1} : {1'b0, width_last_i};
  assign word_a    = WordColW'(held_byte_a >> WordShift);
  assign word_b    = WordColW'(held_byte_b >> WordShift);
  assign two_cols  = held_used[1];
  assign fill_col  = LineColW'((fill_line[0] ? held_byte_b : held_byte_a) >> LineShift);
  assign last_col  = (fill_col == LineColW'(byte_last >> LineShift));

  always_comb begin
    fill_entry_o.side      = issue_side;
    fill_entry_o.side_slot = side_slot;
    fill_entry_o.row       = held_row[fill_line];
    if (issue_side) begin
      fill_entry_o.word  = fill_line[0] ? word_b : word_a;
      fill_entry_o.beats = (two_cols || (word_a == word_b)) ? 3'd1 : 3'd2;
    end else begin
      fill_entry_o.word  = {fill_col, 2'b00};
      fill_entry_o.beats = last_col ? 3'({1'b0, byte_last[5:4]} + 3'd1) : 3'd4;
    end
  end

  assign fill_push_o     = issue_fill;

  // ===========================================================================
  // Request record
  // ===========================================================================

  assign req_o.need      = fill_count + FillSeqW'(issue_fill);
  assign req_o.side_slot = side_slot;
  assign req_o.side      = side;
  assign req_o.cached    = cached;
  assign req_o.w         = held_w;
  assign req_o.fy        = held_fy;
  assign req_o.fx        = held_fx;
  assign req_o.wide      = wide_i;
  assign req_o.yb_slot   = held_set[2].slot;
  assign req_o.ya_slot   = held_set[0].slot;
  assign req_o.xb        = held_byte_b;
  assign req_o.xa        = held_byte_a;

  // ===========================================================================
  // Counters, forward registers and tag updates
  // ===========================================================================
  logic         retire_valid;
  warp_retire_t retire_lines;
  set_t         retire_set   [Lines];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      issue_count  <= '0;
      fill_count   <= '0;
      in_flight    <= '0;
      retire_valid <= 1'b0;
      fwd_push     <= 1'b0;
      fwd_alloc    <= 1'b0;
    end else begin
      issue_count  <= issue_count + SeqW'(req_push_o);
      fill_count   <= fill_count + FillSeqW'(issue_fill);
      in_flight    <= in_flight + QueuedW'(req_push_o) - QueuedW'(retire_i);
      retire_valid <= retire_i;
      fwd_push     <= req_push_o;
      fwd_alloc    <= issue_fill && !issue_side;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_i) begin
      retire_lines <= retire_lines_i;
    end
    if (req_push_o) begin
      fwd_push_set    <= held_set;
      fwd_push_cached <= cached;
    end
    if (issue_fill && !issue_side) begin
      fwd_alloc_set <= held_set[fill_line];
      fwd_alloc_row <= held_row[fill_line][DimW-1:SlotW];
    end
  end

  assign retire_set[0].slot = retire_lines.ya_slot;
  assign retire_set[1].slot = retire_lines.ya_slot;
  assign retire_set[2].slot = retire_lines.yb_slot;
  assign retire_set[3].slot = retire_lines.yb_slot;
  assign retire_set[0].col  = LineIdxW'(retire_lines.col_a);
  assign retire_set[1].col  = LineIdxW'(retire_lines.col_b);
  assign retire_set[2].col  = LineIdxW'(retire_lines.col_a);
  assign retire_set[3].col  = LineIdxW'(retire_lines.col_b);

  // The lines of one request lie in distinct sets, so a set gains and loses
  // at most one reference per clock.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    for (genvar col = 0; col < NumLines; col++) begin : g_col
      logic [Lines-1:0] push_match;
      logic [Lines-1:0] retire_match;
      logic             gain;
      logic             lose;

      for (genvar line = 0; line < Lines; line++) begin : g_line
        assign push_match[line]   = cached[line] && (held_set[line].slot == SlotW'(slot))
                                 && (held_set[line].col == LineIdxW'(col));
        assign retire_match[line] = retire_lines.cached[line] && (retire_set[line].slot == SlotW'(slot))
                                 && (retire_set[line].col == LineIdxW'(col));
      end

      assign gain = req_push_o && (|push_match);
      assign lose = retire_valid && (|retire_match);

      always_ff @(posedge clk_i) begin
        if (!rst_ni || clear_i) begin
          ref_count[slot][col] <= '0;
          tag_valid[slot][col] <= 1'b0;
        end else begin
          ref_count[slot][col] <= ref_count[slot][col] + SetRefW'(gain) - SetRefW'(lose);
          if (issue_fill && !issue_side && (held_set[fill_line].slot == SlotW'(slot))
              && (held_set[fill_line].col == LineIdxW'(col))) begin
            tag_valid[slot][col] <= 1'b1;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (issue_fill && !issue_side && (held_set[fill_line].slot == SlotW'(slot))
            && (held_set[fill_line].col == LineIdxW'(col))) begin
          tag_row[slot][col] <= held_row[fill_line][DimW-1:SlotW];
        end
      end
    end
  end

endmodule
