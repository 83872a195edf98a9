// =============================================================================
// sgof_warp_cache_formal_top.sv : warp tag stage proof harness
// =============================================================================

module sgof_warp_cache_formal_top
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH  = 128,
    parameter  int unsigned LAT_DEPTH  = 2,
    parameter  int unsigned FILL_DEPTH = 2,
    localparam int unsigned NumLines   = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64,
    localparam int unsigned LineIdxW   = (NumLines > 1) ? $clog2(NumLines) : 1
) (
    input logic clk_i,

    input logic            clear_i,
    input logic            wide_i,
    input logic [DimW-1:0] width_last_i,

    input logic      in_valid_i,
    input warp_pos_t in_pos_i,

    input logic fill_room_i,
    input logic beat_valid_i,
    input logic beat_last_i,
    input logic retire_ready_i
);

  localparam int unsigned LatCountW = $clog2(LAT_DEPTH + 1);
  localparam int unsigned FillCountW = $clog2(FILL_DEPTH + 1);
  localparam int unsigned SetCountW = $clog2(4 * LAT_DEPTH + 2);

  typedef struct packed {
    logic                side;
    logic [SlotW-1:0]    slot;
    logic [LineIdxW-1:0] col;
    logic [RowTagW-1:0]  row;
  } fill_t;

  typedef struct packed {
    logic [Lines-1:0]    cached;
    logic [LineColW-1:0] col_b;
    logic [LineColW-1:0] col_a;
    logic [SlotW-1:0]    yb_slot;
    logic [SlotW-1:0]    ya_slot;
  } queued_t;

  function automatic logic reads_set(input queued_t request, input int line, input logic [SlotW-1:0] slot,
                                     input logic [LineIdxW-1:0] col);
    logic [SlotW-1:0]    line_slot;
    logic [LineIdxW-1:0] line_col;
    line_slot = (line < 2) ? request.ya_slot : request.yb_slot;
    line_col  = LineIdxW'(((line % 2) == 0) ? request.col_a : request.col_b);
    return request.cached[line] && (line_slot == slot) && (line_col == col);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  // The width and texel size change only with a clear, as at a pass start. A
  // level-1 row holds at most half of MAX_WIDTH texels, rounded up.
  logic            wide_q;
  logic [DimW-1:0] width_last_q;
  logic            width_legal;

  assign width_legal = wide_i ? (32'(width_last_i) < (MAX_WIDTH + 1) / 2) : (32'(width_last_i) < MAX_WIDTH);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wide_q       <= 1'b0;
      width_last_q <= '0;
    end else if (clear_i) begin
      wide_q       <= wide_i;
      width_last_q <= width_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    assume (!clear_i || width_legal);
  end

  // ---------------------------------------------------------------------------
  // Sample positions
  // ---------------------------------------------------------------------------
  // The position stage clamps xb = xa + 1 and yb = ya + 1 into the frame.
  logic pos_legal;

  assign pos_legal = ((in_pos_i.xb == in_pos_i.xa) || (in_pos_i.xb == in_pos_i.xa + DimW'(1)))
                  && ((in_pos_i.yb == in_pos_i.ya) || (in_pos_i.yb == in_pos_i.ya + DimW'(1)))
                  && (in_pos_i.yb >= in_pos_i.ya) && (in_pos_i.xb >= in_pos_i.xa) && (in_pos_i.xb <= width_last_q);

  always_ff @(posedge clk_i) begin
    assume (!in_valid_i || pos_legal);
  end

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------
  logic         in_ready;
  logic         fill_room;
  logic         fill_push;
  fill_entry_t  fill_entry;
  logic         req_push;
  warp_req_t    req;
  logic         retire;
  warp_retire_t retire_lines;

  sgof_warp_tag #(
      .MAX_WIDTH(MAX_WIDTH),
      .LAT_DEPTH(LAT_DEPTH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .width_last_i  (width_last_q),
      .wide_i        (wide_q),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (in_ready),
      .in_pos_i      (in_pos_i),
      .fill_room_i   (fill_room),
      .fill_push_o   (fill_push),
      .fill_entry_o  (fill_entry),
      .req_push_o    (req_push),
      .req_o         (req),
      .retire_i      (retire),
      .retire_lines_i(retire_lines)
  );

  // ---------------------------------------------------------------------------
  // Fill unit model
  // ---------------------------------------------------------------------------
  // Fills are written in issue order, one beat at a time, and a fill is
  // counted as done in the cycle after its last beat. A clear empties the
  // queue, as the DMA drops the beats of a stopped job.
  fill_t                  fill_queue  [FILL_DEPTH];
  logic  [FillCountW-1:0] fill_queued;
  logic  [  FillSeqW-1:0] fills_done;
  logic                   beat;
  logic                   fill_done;
  fill_t                  fill_new;
  fill_t                  fill_head;

  assign fill_room     = fill_room_i && (fill_queued < FillCountW'(FILL_DEPTH));
  assign fill_head     = fill_queue[0];
  assign beat          = beat_valid_i && (fill_queued != '0);
  assign fill_done     = beat && beat_last_i;
  assign fill_new.side = fill_entry.side;
  assign fill_new.slot = fill_entry.row[SlotW-1:0];
  assign fill_new.col  = LineIdxW'(fill_entry.word >> 2);
  assign fill_new.row  = fill_entry.row[DimW-1:SlotW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      fill_queued <= '0;
      fills_done  <= '0;
    end else begin
      fill_queued <= fill_queued + FillCountW'(fill_push) - FillCountW'(fill_done);
      fills_done  <= fills_done + FillSeqW'(fill_done);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < FILL_DEPTH; entry++) begin
      if (fill_done && (entry + 1 < FILL_DEPTH)) begin
        fill_queue[entry] <= fill_queue[entry+1];
      end
    end
    if (fill_push) begin
      fill_queue[fill_queued-FillCountW'(fill_done)] <= fill_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Latency FIFO model
  // ---------------------------------------------------------------------------
  // The head retires at a free time once every fill issued up to it is done.
  // Each entry counts the fills ahead of it, which the tag stage's fill
  // number of the request must match.
  queued_t                  lat_queue  [LAT_DEPTH];
  logic    [FillCountW-1:0] lat_ahead  [LAT_DEPTH];
  logic    [ LatCountW-1:0] lat_queued;
  queued_t                  lat_new;
  queued_t                  lat_head;
  logic    [FillCountW-1:0] new_ahead;

  assign lat_new.cached       = req.cached;
  assign lat_new.col_b        = LineColW'(req.xb >> LineShift);
  assign lat_new.col_a        = LineColW'(req.xa >> LineShift);
  assign lat_new.yb_slot      = req.yb_slot;
  assign lat_new.ya_slot      = req.ya_slot;
  assign lat_head             = lat_queue[0];
  assign new_ahead            = fill_queued + FillCountW'(fill_push) - FillCountW'(fill_done);
  assign retire               = retire_ready_i && (lat_queued != '0) && (lat_ahead[0] == '0);

  assign retire_lines.cached  = lat_head.cached;
  assign retire_lines.col_b   = lat_head.col_b;
  assign retire_lines.col_a   = lat_head.col_a;
  assign retire_lines.yb_slot = lat_head.yb_slot;
  assign retire_lines.ya_slot = lat_head.ya_slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      lat_queued <= '0;
    end else begin
      lat_queued <= lat_queued + LatCountW'(req_push) - LatCountW'(retire);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < LAT_DEPTH; entry++) begin
      if (retire && (entry + 1 < LAT_DEPTH)) begin
        lat_queue[entry] <= lat_queue[entry+1];
      end
    end
    for (int entry = 0; entry < LAT_DEPTH; entry++) begin
      if (retire && (entry + 1 < LAT_DEPTH)) begin
        lat_ahead[entry] <= lat_ahead[entry+1] - FillCountW'(fill_done && (lat_ahead[entry+1] != '0));
      end else begin
        lat_ahead[entry] <= lat_ahead[entry] - FillCountW'(fill_done && (lat_ahead[entry] != '0));
      end
    end
    if (req_push) begin
      lat_queue[lat_queued-LatCountW'(retire)] <= lat_new;
      lat_ahead[lat_queued-LatCountW'(retire)] <= new_ahead;
    end
  end

  // ---------------------------------------------------------------------------
  // Helper invariants
  // ---------------------------------------------------------------------------
  // Queue counts and the fill numbers of the tag stage
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (32'(dut.in_flight) == 32'(lat_queued));
      assert (32'(lat_queued) <= LAT_DEPTH);
      assert (32'(fill_queued) <= FILL_DEPTH);
      assert (dut.fill_count == fills_done + FillSeqW'(fill_queued));
      assert (!req_push || (req.need == fills_done + FillSeqW'(fill_queued) + FillSeqW'(fill_push)));
      assert (wide_q ? (32'(width_last_q) < (MAX_WIDTH + 1) / 2) : (32'(width_last_q) < MAX_WIDTH));
    end
  end

  // Requests waiting for fills, oldest first
  for (genvar entry = 0; entry < LAT_DEPTH; entry++) begin : g_lat_entry
    queued_t entry_req;
    logic    entry_valid;
    logic    entry_ahead_ok;

    assign entry_req   = lat_queue[entry];
    assign entry_valid = (32'(lat_queued) > entry);
    if (entry == 0) begin : g_first
      assign entry_ahead_ok = (lat_ahead[entry] <= fill_queued);
    end else begin : g_later
      assign entry_ahead_ok = (lat_ahead[entry] <= fill_queued) && (lat_ahead[entry-1] <= lat_ahead[entry]);
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (!entry_valid || entry_ahead_ok);
        assert (!entry_valid || ((32'(entry_req.col_a) < NumLines) && (32'(entry_req.col_b) < NumLines)));
        assert (!entry_valid || !(entry_req.cached[1] || entry_req.cached[3]) || (entry_req.col_a != entry_req.col_b));
        assert (!entry_valid || !(entry_req.cached[2] || entry_req.cached[3])
                || (entry_req.ya_slot != entry_req.yb_slot));
      end
    end
  end

  // Retired lines waiting for the count update
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!dut.retire_valid || ((32'(dut.retire_lines.col_a) < NumLines)
                                    && (32'(dut.retire_lines.col_b) < NumLines)));
      assert (!dut.retire_valid || !(dut.retire_lines.cached[1] || dut.retire_lines.cached[3])
              || (dut.retire_lines.col_a != dut.retire_lines.col_b));
      assert (!dut.retire_valid || !(dut.retire_lines.cached[2] || dut.retire_lines.cached[3])
              || (dut.retire_lines.ya_slot != dut.retire_lines.yb_slot));
    end
  end

  // Held pixel: lines in distinct sets that match its rows and columns, true
  // hits, and no queued reader of a line it found idle
  for (genvar line = 0; line < Lines; line++) begin : g_held_line
    logic [   ByteW-1:0] line_byte;
    logic [   SlotW-1:0] line_slot;
    logic [LineIdxW-1:0] line_col;
    logic [ RowTagW-1:0] line_row;
    logic                tag_match;
    logic                set_ok;

    assign line_byte = ((line % 2) == 0) ? dut.held_byte_a : dut.held_byte_b;
    assign line_slot = dut.held_set[line].slot;
    assign line_col = dut.held_set[line].col;
    assign line_row = dut.held_row[line][DimW-1:SlotW];
    assign tag_match = dut.tag_valid[line_slot][line_col] && (dut.tag_row[line_slot][line_col] == line_row);
    assign set_ok    = (line_slot == dut.held_row[line][SlotW-1:0])
                    && (dut.held_row[line] == dut.held_row[(line < 2) ? 0 : 2])
                    && (line_col == LineIdxW'(line_byte >> LineShift))
                    && (32'(line_byte >> LineShift) < NumLines);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (!dut.held_valid || set_ok);
        assert (!dut.held_valid || !dut.held_used[line] || dut.held_done[line] || (dut.hit[line] == tag_match));
        assert (!dut.held_valid || !dut.held_used[line] || dut.busy[line]
                || (dut.ref_count[line_slot][line_col] == '0));
        assert (!dut.held_valid || !dut.held_used[line] || !dut.held_done[line] || dut.busy[line] || tag_match);
        assert (!dut.held_valid || !dut.held_done[line] || (dut.held_used[line] && !dut.hit[line]));
      end
    end

    for (genvar other = line + 1; other < Lines; other++) begin : g_other
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          assert (!dut.held_valid || !dut.held_used[line] || !dut.held_used[other]
                  || (dut.held_set[line] != dut.held_set[other]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!dut.held_valid || dut.held_used[0]);
      assert (!dut.held_valid || (dut.held_used[3] == (dut.held_used[1] && dut.held_used[2])));
    end
  end

  // Sets: the tag stage count, the shadow count and the queued requests
  // agree, readers find their row in the tag, and a line fill in the queue
  // holds the tag of its set and has a reader that waits for it.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_set_slot
    for (genvar col = 0; col < NumLines; col++) begin : g_set_col
      logic [SetCountW-1:0] pending_lose;
      logic [SetCountW-1:0] queued_readers;

      always_comb begin
        pending_lose = '0;
        for (int line = 0; line < Lines; line++) begin
          if (dut.retire_valid && dut.retire_lines.cached[line] && (dut.retire_set[line].slot == SlotW'(slot))
              && (dut.retire_set[line].col == LineIdxW'(col))) begin
            pending_lose = pending_lose + SetCountW'(1);
          end
        end
        queued_readers = '0;
        for (int entry = 0; entry < LAT_DEPTH; entry++) begin
          for (int line = 0; line < Lines; line++) begin
            if ((32'(lat_queued) > entry) && reads_set(
                    lat_queue[entry], line, SlotW'(slot), LineIdxW'(col)
                )) begin
              queued_readers = queued_readers + SetCountW'(1);
            end
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          assert (32'(dut.ref_count[slot][col]) == 32'(u_prop.count[slot][col]) + 32'(pending_lose));
          assert (SetCountW'(u_prop.count[slot][col]) == queued_readers);
          assert ((u_prop.count[slot][col] == '0)
                  || (dut.tag_valid[slot][col] && (dut.tag_row[slot][col] == u_prop.row[slot][col])));
        end
      end
    end
  end

  for (genvar place = 0; place < FILL_DEPTH; place++) begin : g_fill_entry
    fill_t fill;
    logic  fill_line;
    logic  owned;

    assign fill      = fill_queue[place];
    assign fill_line = (32'(fill_queued) > place) && !fill.side;

    always_comb begin
      owned = 1'b0;
      for (int entry = 0; entry < LAT_DEPTH; entry++) begin
        for (int line = 0; line < Lines; line++) begin
          if ((32'(lat_queued) > entry) && (32'(lat_ahead[entry]) > place) && reads_set(
                  lat_queue[entry], line, fill.slot, fill.col
              )) begin
            owned = 1'b1;
          end
        end
      end
      for (int line = 0; line < Lines; line++) begin
        if (dut.held_valid && dut.held_used[line] && dut.held_done[line] && !dut.busy[line]
            && (dut.held_set[line].slot == fill.slot) && (dut.held_set[line].col == fill.col)) begin
          owned = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (!fill_line || (dut.tag_valid[fill.slot][fill.col] && (dut.tag_row[fill.slot][fill.col] == fill.row)));
        assert (!fill_line || owned);
      end
    end

    for (genvar other = place + 1; other < FILL_DEPTH; other++) begin : g_other
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          assert (!fill_line || (32'(fill_queued) <= other) || fill_queue[other].side
                  || (fill_queue[other].slot != fill.slot) || (fill_queue[other].col != fill.col));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read cache rule
  // ---------------------------------------------------------------------------
  sgof_warp_cache_prop #(
      .MAX_WIDTH(MAX_WIDTH),
      .LAT_DEPTH(LAT_DEPTH)
  ) u_prop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .req_push    (req_push),
      .req         (req),
      .req_row     (dut.held_row),
      .retire      (retire),
      .retire_lines(retire_lines),
      .fill_push   (fill_push),
      .fill_entry  (fill_entry),
      .write_valid (beat),
      .write_side  (fill_head.side),
      .write_slot  (fill_head.slot),
      .write_col   (fill_head.col),
      .write_row   (fill_head.row),
      .tag_valid   (dut.tag_valid),
      .tag_row     (dut.tag_row)
  );

endmodule
