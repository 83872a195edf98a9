// =============================================================================
// sgof_sgm_census.sv : line buffers, census and slot head
// =============================================================================

module sgof_sgm_census
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = SgmDefaultMaxWidth,
    parameter int unsigned MAX_DISP  = SgmDefaultMaxDisp
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_sgm_ctl_if.unit ctl,

    sgof_stream_if.dst left_in,
    sgof_stream_if.dst right_in,

    sgof_wr_if.mon even_wr,
    sgof_wr_if.mon odd_wr,

    sgof_sgm_census_if.src out
);

  // ---------------------------------------------------------------------------
  // Line buffer geometry
  // ---------------------------------------------------------------------------
  // Pair p reads rows 2p-3 to 2p+4 while rows 2p+5 and 2p+6 arrive, so a
  // ring of ten rows lets reading and writing overlap.
  localparam int unsigned Rows = 10;
  localparam int unsigned SlotW = $clog2(Rows);
  localparam int unsigned Taps = 2 * CensusRadius + 1;
  localparam int unsigned WindowRows = Taps + 1;
  localparam int unsigned WordPix = 16;
  localparam int unsigned SelectW = $clog2(WordPix);
  localparam int unsigned Blocks = (MAX_WIDTH + WordPix - 1) / WordPix;
  localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1;
  localparam int unsigned TickW = DimW + 1;
  localparam int unsigned ColumnW = 4 * CensusW;
  localparam int unsigned ColumnDepth = 4;
  localparam int unsigned ReserveW = $clog2(ColumnDepth + 1);

  typedef enum logic [1:0] {
    EngineIdle  = 2'd0,
    EngineSetup = 2'd1,
    EngineWait  = 2'd2,
    EngineRun   = 2'd3
  } engine_state_e;

  if ((MAX_DISP % Lanes != 0) || (MAX_DISP / Lanes > (1 << GroupW))) begin : g_max_disp_check
    $error("MAX_DISP must be a multiple of 16 up to 128");
  end

  logic start;
  logic flush;

  assign start = ctl.start;
  assign flush = ctl.flush;

  // ---------------------------------------------------------------------------
  // Job geometry
  // ---------------------------------------------------------------------------
  logic [ DimW-1:0] last_col;
  logic [ DimW-1:0] last_row;
  logic [   DimW:0] height;
  logic [ DimW-1:0] last_pair;
  logic             last_pair_b;
  logic [TickW-1:0] last_tick;

  always_ff @(posedge clk_i) begin
    if (start) begin
      last_col    <= ctl.cfg.width - DimW'(1);
      last_row    <= ctl.cfg.height - DimW'(1);
      height      <= (DimW + 1)'(ctl.cfg.height);
      last_pair   <= (ctl.cfg.height - DimW'(1)) >> 1;
      last_pair_b <= !ctl.cfg.height[0];
      last_tick   <= TickW'(ctl.cfg.width) + TickW'(CensusRadius - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Pair sequence
  // ---------------------------------------------------------------------------
  // A pair takes W+3 column ticks. Tick t shifts column min(t, W-1) into the
  // window and ticks from 3 on finish pixel t-3.
  engine_state_e                state;
  logic          [    DimW-1:0] pair;
  logic          [    DimW+1:0] rows_below;  // H - (2p - 3)
  logic          [         1:0] rows_above;  // window rows above row 0
  logic          [   SlotW-1:0] base_slot;  // (2p - 3) mod 10
  logic          [      DimW:0] need_rows;  // min(2p + 5, H)
  logic          [      DimW:0] write_limit;
  logic          [   SlotW-1:0] map                                    [WindowRows];
  logic          [   SlotW-1:0] map_next                               [WindowRows];
  logic          [    Rows-1:0] used;
  logic          [    Rows-1:0] used_next;
  logic          [      DimW:0] left_rows;
  logic          [      DimW:0] right_rows;
  logic                         rows_ready;
  logic          [   TickW-1:0] tick;
  logic          [    DimW-1:0] col;
  logic          [  BlockW-1:0] next_block;
  logic                         tick_emit;
  logic                         tick_fire;
  logic                         tick_last;
  logic                         block_end;
  logic                         prime;
  logic          [    Rows-1:0] read;
  logic          [  BlockW-1:0] read_block;
  logic          [ReserveW-1:0] reserved;
  logic                         column_pop;

  logic          [      DimW:0] first_need;

  assign first_need = ((DimW + 1)'(ctl.cfg.height) < (DimW + 1)'(2 * CensusRadius - 1)) ?
      (DimW + 1)'(ctl.cfg.height) : (DimW + 1)'(2 * CensusRadius - 1);
  assign rows_ready = (left_rows >= need_rows) && (right_rows >= need_rows);
  assign prime = (state == EngineWait) && rows_ready;
  assign tick_emit = (tick >= TickW'(CensusRadius));
  assign tick_fire = (state == EngineRun) && (!tick_emit || (reserved != ReserveW'(ColumnDepth)));
  assign tick_last = (tick == last_tick);
  assign block_end = (col[SelectW-1:0] == SelectW'(WordPix - 1)) && (col != last_col);
  assign read = used & {Rows{prime || (tick_fire && block_end)}};
  assign read_block = prime ? '0 : next_block;

  // Window row to ring slot, rows clamped to the frame
  always_comb begin
    used_next = '0;
    for (int unsigned offset = 0; offset < WindowRows; offset++) begin
      if (offset < 32'(rows_above)) begin
        map_next[offset] = '0;
      end else if ((offset > 0) && ((DimW + 2)'(offset) >= rows_below)) begin
        map_next[offset] = map_next[offset-1];
      end else if (32'(base_slot) + offset >= Rows) begin
        map_next[offset] = SlotW'(32'(base_slot) + offset - Rows);
      end else begin
        map_next[offset] = SlotW'(32'(base_slot) + offset);
      end
      used_next[map_next[offset]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      state <= EngineIdle;
    end else if (start) begin
      state <= EngineSetup;
    end else begin
      case (state)
        EngineSetup: state <= EngineWait;
        EngineWait: state <= rows_ready ? EngineRun : EngineWait;
        EngineRun: begin
          if (tick_fire && tick_last) begin
            state <= (pair == last_pair) ? EngineIdle : EngineSetup;
          end
        end
        default: state <= EngineIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      pair        <= '0;
      write_limit <= (DimW + 1)'(Rows);
    end else if (start) begin
      pair <= '0;
      rows_below <= (DimW + 2)'(ctl.cfg.height) + (DimW + 2)'(CensusRadius);
      rows_above <= 2'(CensusRadius);
      base_slot <= SlotW'(Rows - CensusRadius);
      need_rows <= first_need;
      write_limit <= (DimW + 1)'(Rows);
    end else if ((state == EngineRun) && tick_fire && tick_last) begin
      // Pair p is read out, so rows up to 2p+8 may now be written
      pair       <= pair + DimW'(1);
      rows_below <= rows_below - (DimW + 2)'(2);
      rows_above <= (rows_above > 2'd2) ? rows_above - 2'd2 : '0;
      base_slot  <= (base_slot >= SlotW'(Rows - 2)) ? base_slot - SlotW'(Rows - 2) : base_slot + SlotW'(2);
      need_rows  <= (need_rows + (DimW + 1)'(2) > height) ? height : need_rows + (DimW + 1)'(2);
      if (pair != '0) begin
        write_limit <= {pair, 1'b1} + (DimW + 1)'(Rows - 2);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state == EngineSetup) begin
      map  <= map_next;
      used <= used_next;
    end
  end

  // Column ticks and block reads
  // The held read word of each row RAM is the block of 16 columns being
  // shifted in, so the next block is read in the tick that takes the last
  // column of the current one, and no other read may touch these RAMs.
  always_ff @(posedge clk_i) begin
    if (prime) begin
      tick       <= '0;
      col        <= '0;
      next_block <= BlockW'(1);
    end else if (tick_fire) begin
      tick <= tick + TickW'(1);
      if (col != last_col) begin
        col <= col + DimW'(1);
      end
      if (block_end) begin
        next_block <= next_block + BlockW'(1);
      end
    end
  end

  // Column words reserved in the FIFO, counted from the tick on
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush || start) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + ReserveW'(tick_fire && tick_emit) - ReserveW'(column_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------
  logic [Rows-1:0][PixW-1:0] left_pixels;
  logic [Rows-1:0][PixW-1:0] right_pixels;

  sgof_sgm_census_lines #(
      .MaxWidth(MAX_WIDTH),
      .Rows    (Rows)
  ) u_left_lines (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .flush_i      (flush),
      .last_col_i   (last_col),
      .last_row_i   (last_row),
      .write_limit_i(write_limit),
      .in           (left_in),
      .rows_done_o  (left_rows),
      .read_i       (read),
      .read_block_i (read_block),
      .select_i     (tick_fire),
      .select_rows_i(used),
      .select_lane_i(col[SelectW-1:0]),
      .pixel_o      (left_pixels)
  );

  sgof_sgm_census_lines #(
      .MaxWidth(MAX_WIDTH),
      .Rows    (Rows)
  ) u_right_lines (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .flush_i      (flush),
      .last_col_i   (last_col),
      .last_row_i   (last_row),
      .write_limit_i(write_limit),
      .in           (right_in),
      .rows_done_o  (right_rows),
      .read_i       (read),
      .read_block_i (read_block),
      .select_i     (tick_fire),
      .select_rows_i(used),
      .select_lane_i(col[SelectW-1:0]),
      .pixel_o      (right_pixels)
  );

  // ---------------------------------------------------------------------------
  // Window and census pipeline
  // ---------------------------------------------------------------------------
  logic    shift_valid;
  logic    shift_fill;
  logic    shift_emit;
  logic    census_valid;
  logic    column_valid;
  census_t left_a;
  census_t left_b;
  census_t right_a;
  census_t right_b;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush || start) begin
      shift_valid  <= 1'b0;
      census_valid <= 1'b0;
      column_valid <= 1'b0;
    end else begin
      shift_valid  <= tick_fire;
      census_valid <= shift_valid && shift_emit;
      column_valid <= census_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_fire) begin
      shift_fill <= (tick == '0);
      shift_emit <= tick_emit;
    end
  end

  sgof_sgm_census_window #(
      .Rows(Rows)
  ) u_left_window (
      .clk_i     (clk_i),
      .shift_i   (shift_valid),
      .fill_i    (shift_fill),
      .pixel_i   (left_pixels),
      .map_i     (map),
      .census_i  (census_valid),
      .a_census_o(left_a),
      .b_census_o(left_b)
  );

  sgof_sgm_census_window #(
      .Rows(Rows)
  ) u_right_window (
      .clk_i     (clk_i),
      .shift_i   (shift_valid),
      .fill_i    (shift_fill),
      .pixel_i   (right_pixels),
      .map_i     (map),
      .census_i  (census_valid),
      .a_census_o(right_a),
      .b_census_o(right_b)
  );

  // ---------------------------------------------------------------------------
  // Column FIFO and slot head
  // ---------------------------------------------------------------------------
  logic               column_out_valid;
  logic [ColumnW-1:0] column_out;

  sgof_fifo #(
      .Width(ColumnW),
      .Depth(ColumnDepth)
  ) u_columns (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush || start),
      .in_valid_i (column_valid),
      .in_ready_o (),
      .in_data_i  ({left_a, right_a, left_b, right_b}),
      .out_valid_o(column_out_valid),
      .out_ready_i(column_pop),
      .out_data_o (column_out),
      .count_o    ()
  );

  sgof_sgm_census_head u_head (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .flush_i          (flush),
      .last_col_i       (last_col),
      .last_pair_i      (last_pair),
      .first_pair_b_i   (ctl.cfg.height > DimW'(1)),
      .last_pair_b_i    (last_pair_b),
      .groups_i         (ctl.cfg.groups),
      .column_valid_i   (column_out_valid),
      .column_i         (column_out),
      .column_pop_o     (column_pop),
      .even_credit_ret_i(even_wr.credit_ret),
      .odd_credit_ret_i (odd_wr.credit_ret),
      .out              (out)
  );

endmodule
