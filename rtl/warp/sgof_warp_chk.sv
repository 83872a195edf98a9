// =============================================================================
// sgof_warp_chk.sv : warp cache and stream assertions
// =============================================================================

module sgof_warp_chk
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH = DefaultMaxWidth,
    localparam int unsigned LatCountW = $clog2(LatDepth + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         pass_start,
    input logic                         pass_flush,
    input pass_cfg_t                    pass_cfg,
    input logic                         port_start,
    input pass_cfg_t                    port_cfg,
    input logic                         active,
    input logic                         has_coarse,
    input logic                         wide,
    input logic         [     DimW-1:0] width_last,
    input logic         [     DimW-1:0] height_last,
    input logic         [    AddrW-1:0] i2_base,
    input logic         [    AddrW-1:0] i2_stride,
    input logic                         coarse_valid,
    input logic                         coarse_ready,
    input logic                         coarse_eol,
    input logic                         coarse_eof,
    input logic                         pix_valid,
    input logic                         pix_ready,
    input warp_pix_t                    pix,
    input logic                         pos_valid,
    input logic                         pos_ready,
    input warp_pos_t                    pos,
    input logic                         fill_push,
    input fill_entry_t                  fill_entry,
    input logic                         req_push,
    input warp_req_t                    req,
    input logic         [     DimW-1:0] req_row          [Lines],
    input logic                         retire,
    input logic         [LatCountW-1:0] lat_count,
    input logic                         head_valid,
    input logic                         held_valid,
    input logic                         pos_busy,
    input logic                         gen_busy,
    input logic                         fill_busy,
    input logic                         interp_busy,
    input logic         [ NumBanks-1:0] cache_en,
    input logic         [ NumBanks-1:0] side_en,
    input logic                         lat_read,
    input logic         [          1:0] coarse_ram_en,
    input logic                         pos_operand_en,
    input logic         [          1:0] weight_operand_en,
    input logic                         addr_operand_en,
    input logic                         fill_req_valid,
    input logic                         fill_req_ready,
    input logic         [    AddrW-1:0] fill_req_addr,
    input logic         [          2:0] fill_req_beats,
    input logic                         fill_rsp_valid,
    input logic                         fill_rsp_ready,
    input logic                         fill_rsp_last,
    input logic                         beat_valid,
    input logic                         beat_taken,
    input logic                         beat_last,
    input logic                         out_valid,
    input logic                         out_ready,
    input warp_sample_t                 out_sample
);

  localparam int unsigned NumLines = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64;
  localparam int unsigned RingDepth = 256;

  // ===========================================================================
  // Shadow of the cache contents
  // ===========================================================================
  // A set holds row content_row once the last beat of its line fill has been
  // written, one cycle after the beat leaves the response buffer.
  logic                    content_valid   [    Slots] [NumLines];
  logic        [ DimW-1:0] content_row     [    Slots] [NumLines];
  int unsigned             users           [    Slots] [NumLines];

  // Fills issued by the tag stage, in port order
  logic                    fill_ring_side  [RingDepth];
  logic        [SlotW-1:0] fill_ring_slot  [RingDepth];
  int unsigned             fill_ring_line  [RingDepth];
  logic        [ DimW-1:0] fill_ring_row   [RingDepth];
  logic        [      2:0] fill_ring_beats [RingDepth];
  int unsigned             fill_head;
  int unsigned             fill_tail;
  int unsigned             rsp_beat;
  int unsigned             port_fills;
  logic                    done_pending;
  logic        [SlotW-1:0] done_slot;
  int unsigned             done_line;
  logic        [ DimW-1:0] done_row;

  // Requests between the tag stage and the banks
  logic        [Lines-1:0] ring_cached     [RingDepth];
  logic        [SlotW-1:0] ring_slot       [RingDepth] [   Lines];
  int unsigned             ring_line       [RingDepth] [   Lines];
  logic        [ DimW-1:0] ring_row        [RingDepth] [   Lines];
  int unsigned             ring_fills      [RingDepth];
  int unsigned             req_head;
  int unsigned             req_tail;
  int unsigned             fills_written;
  logic                    written_pending;

  logic                    coarse_fire;
  logic                    rsp_fire;
  logic                    beat_fire;
  logic                    out_fire;
  logic                    pix_fire;
  logic                    fill_fire;

  assign coarse_fire = coarse_valid && coarse_ready;
  assign rsp_fire    = fill_rsp_valid && fill_rsp_ready;
  assign beat_fire   = beat_valid && beat_taken;
  assign out_fire    = out_valid && out_ready;
  assign pix_fire    = pix_valid && pix_ready;
  assign fill_fire   = fill_req_valid && fill_req_ready;

  // Sets of the pushed request
  int unsigned push_line[Lines];

  always_comb begin
    for (int line = 0; line < int'(Lines); line++) begin
      push_line[line] = ((line % 2) == 0) ? int'(req.xa) / 64 : int'(req.xb) / 64;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start || pass_flush) begin
      content_valid   <= '{default: '0};
      users           <= '{default: 0};
      fill_head       <= 0;
      fill_tail       <= 0;
      rsp_beat        <= 0;
      port_fills      <= 0;
      done_pending    <= 1'b0;
      req_head        <= 0;
      req_tail        <= 0;
      fills_written   <= 0;
      written_pending <= 1'b0;
    end else begin
      // Fill issue and completion
      if (fill_push) begin
        fill_ring_side[fill_tail%RingDepth]  <= fill_entry.side;
        fill_ring_slot[fill_tail%RingDepth]  <= fill_entry.row[SlotW-1:0];
        fill_ring_line[fill_tail%RingDepth]  <= int'(fill_entry.word) / 4;
        fill_ring_row[fill_tail%RingDepth]   <= fill_entry.row;
        fill_ring_beats[fill_tail%RingDepth] <= fill_entry.beats;
        fill_tail                            <= fill_tail + 1;
      end
      port_fills <= port_fills + int'(fill_fire) - int'(rsp_fire && fill_rsp_last);
      done_pending <= beat_fire && beat_last && !fill_ring_side[fill_head%RingDepth];
      written_pending <= beat_fire && beat_last;
      fills_written <= fills_written + int'(written_pending);
      if (beat_fire) begin
        done_slot <= fill_ring_slot[fill_head%RingDepth];
        done_line <= fill_ring_line[fill_head%RingDepth];
        done_row  <= fill_ring_row[fill_head%RingDepth];
        if (rsp_beat == 0 && !fill_ring_side[fill_head%RingDepth]) begin
          content_valid[fill_ring_slot[fill_head%RingDepth]][fill_ring_line[fill_head%RingDepth]] <= 1'b0;
        end
        if (beat_last) begin
          rsp_beat  <= 0;
          fill_head <= fill_head + 1;
        end else begin
          rsp_beat <= rsp_beat + 1;
        end
      end
      if (done_pending) begin
        content_valid[done_slot][done_line] <= 1'b1;
        content_row[done_slot][done_line]   <= done_row;
      end

      // Queued references of the cached lines
      for (int slot = 0; slot < int'(Slots); slot++) begin
        for (int line = 0; line < int'(NumLines); line++) begin
          int unsigned count;
          count = users[slot][line];
          if (retire) begin
            for (int tap = 0; tap < int'(Lines); tap++) begin
              if (ring_cached[req_head % RingDepth][tap]
                  && (int'(ring_slot[req_head % RingDepth][tap]) == slot)
                  && (ring_line[req_head % RingDepth][tap] == line)) begin
                count = count - 1;
              end
            end
          end
          if (req_push) begin
            for (int tap = 0; tap < int'(Lines); tap++) begin
              if (req.cached[tap] && (int'(req_row[tap][SlotW-1:0]) == slot) && (push_line[tap] == line)) begin
                count = count + 1;
              end
            end
          end
          users[slot][line] <= count;
        end
      end
      if (req_push) begin
        ring_cached[req_tail%RingDepth] <= req.cached;
        ring_fills[req_tail%RingDepth]  <= fill_tail + int'(fill_push);
        for (int tap = 0; tap < int'(Lines); tap++) begin
          ring_slot[req_tail%RingDepth][tap] <= req_row[tap][SlotW-1:0];
          ring_line[req_tail%RingDepth][tap] <= push_line[tap];
          ring_row[req_tail%RingDepth][tap]  <= req_row[tap];
        end
        req_tail <= req_tail + 1;
      end
      if (retire) begin
        req_head <= req_head + 1;
      end
    end
  end

  // Every cached line the head request reads holds the row it needs
  logic retire_lines_held;

  always_comb begin
    retire_lines_held = (req_head != req_tail);
    for (int tap = 0; tap < int'(Lines); tap++) begin
      if (ring_cached[req_head%RingDepth][tap]) begin
        if (!content_valid[ring_slot[req_head % RingDepth][tap]][ring_line[req_head % RingDepth][tap]]
            || (content_row[ring_slot[req_head % RingDepth][tap]][ring_line[req_head % RingDepth][tap]]
                != ring_row[req_head % RingDepth][tap])) begin
          retire_lines_held = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Fill port geometry
  // ===========================================================================
  // A line fill starts a line and stops at its end or at the row end. A side
  // fill reads one or two words inside the row.
  logic        fill_req_inside;
  logic        fill_rsp_last_expected;
  int unsigned fill_offset;
  int unsigned fill_row;
  int unsigned fill_col;
  int unsigned fill_bytes;
  int unsigned row_bytes;

  always_comb begin
    fill_offset = fill_req_addr - i2_base;
    fill_row = (i2_stride != 0) ? fill_offset / i2_stride : 0;
    fill_col = (i2_stride != 0) ? fill_offset % i2_stride : 0;
    row_bytes = (int'(width_last) + 1) << wide;
    fill_bytes = (row_bytes - fill_col < 64) ? row_bytes - fill_col : 64;
    fill_req_inside = (fill_req_addr[3:0] == 4'd0) && (fill_req_addr >= i2_base)
                   && (fill_row <= int'(height_last)) && (fill_col < row_bytes)
                   && (fill_req_beats != 3'd0)
                   && ((fill_col % 64 == 0 && int'(fill_req_beats) == (fill_bytes + 15) / 16)
                       || (int'(fill_req_beats) <= 2 && fill_col + 16 * int'(fill_req_beats) < row_bytes + 16));
    fill_rsp_last_expected = (rsp_beat + 1 == int'(fill_ring_beats[fill_head%RingDepth]));
  end

  // ===========================================================================
  // Raster order and sample count
  // ===========================================================================
  int unsigned pix_x;
  int unsigned pix_y;
  int unsigned out_count;
  int unsigned coarse_col;
  int unsigned coarse_row;
  logic        pass_open;
  logic        pass_complete;

  assign pass_complete = (out_count == (int'(width_last) + 1) * (int'(height_last) + 1));

  // A start in a reset cycle is left from before the reset and opens no pass
  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start || pass_flush) begin
      pix_x     <= 0;
      pix_y     <= 0;
      out_count <= 0;
      pass_open <= rst_ni && pass_start && !pass_flush && (pass_cfg.kind == PassFirst);
    end else begin
      if (pix_fire) begin
        pix_x <= (pix_x == int'(width_last)) ? 0 : pix_x + 1;
        pix_y <= (pix_x == int'(width_last)) ? pix_y + 1 : pix_y;
      end
      if (out_fire) begin
        out_count <= out_count + 1;
      end
    end
  end

  // The coarse port is open from the cycle after the start at the port, before
  // the registered configuration is loaded, so its rows are counted against
  // the configuration at the port.
  int unsigned port_coarse_width_last;
  int unsigned port_coarse_height_last;

  assign port_coarse_width_last  = int'(port_cfg.coarse_width) - 1;
  assign port_coarse_height_last = int'(port_cfg.coarse_height) - 1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || port_start || pass_flush) begin
      coarse_col <= 0;
      coarse_row <= 0;
    end else if (coarse_fire) begin
      coarse_col <= (coarse_col == port_coarse_width_last) ? 0 : coarse_col + 1;
      coarse_row <= (coarse_col == port_coarse_width_last) ? coarse_row + 1 : coarse_row;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Latency FIFO
  a_lat_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_push |-> lat_count < LatCountW'(LatDepth));

  a_push_holds_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_push |-> held_valid);

  a_lat_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lat_count <= LatCountW'(LatDepth));

  // Cache ordering
  a_retire_after_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> retire_lines_held);

  // Side words, like line fills, are written before the request reads them
  a_retire_after_own_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire |-> fills_written >= ring_fills[req_head%RingDepth]);

  a_replace_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push && !fill_entry.side |-> users[fill_entry.row[SlotW-1:0]][int'(fill_entry.word) / 4] == 0);

  // The side slot of request n is free once request n - LatDepth has retired
  a_side_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push && fill_entry.side |-> req_tail - req_head < LatDepth);

  a_side_slot_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push && fill_entry.side |-> int'(fill_entry.side_slot) == req_tail % LatDepth);

  // Fill contract with the DMA
  a_fill_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_fills <= MaxFillOut);

  a_fill_rsp_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_fills != 0 |-> fill_rsp_ready);

  a_fill_req_inside_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_req_valid && fill_req_ready |-> fill_req_inside);

  a_fill_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> fill_head != fill_tail);

  a_fill_rsp_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> beat_last == fill_rsp_last_expected);

  // A beat is written in the cycle it leaves the response buffer, so the
  // buffer never holds one back and its ready stays high.
  a_fill_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid |-> beat_taken);

  a_fill_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_flush)
      fill_req_valid && !fill_req_ready |=> fill_req_valid && $stable(
      fill_req_addr
  ) && $stable(
      fill_req_beats
  ));

  // Streams
  a_pix_raster :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pix_fire |-> int'(pix.x) == pix_x && int'(pix.y) == pix_y);

  a_out_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> !pass_complete);

  a_out_count_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start && pass_open |-> pass_complete);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_flush)
      out_valid && !out_ready |=> out_valid && $stable(
      out_sample
  ));

  a_coarse_eol :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coarse_fire |-> coarse_eol == (coarse_col == port_coarse_width_last));

  a_coarse_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coarse_fire |-> coarse_eof == (coarse_col == port_coarse_width_last
                                     && coarse_row == port_coarse_height_last));

  // Idle outside first passes. The coarse ready is a flop that rises with the
  // registered start, a cycle before the pass configuration is loaded.
  a_idle_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active |-> !fill_req_valid && !out_valid && !req_push);

  a_idle_coarse_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active && !pass_start |-> !coarse_ready);

  a_no_coarse_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !has_coarse && !pass_start |-> !coarse_ready);

  // ===========================================================================
  // Idle enables
  // ===========================================================================
  // With no pixel, request or fill in the unit, and between jobs, every RAM
  // enable and multiplier operand-register enable is low.
  logic unit_idle;

  assign unit_idle = !active || (!gen_busy && !pos_busy && !held_valid && lat_count == '0 && !head_valid
                                 && !interp_busy && !fill_busy && !coarse_fire);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_idle
    a_idle_cache_bank_en :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> !cache_en[bank]);

    a_idle_side_bank_en :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> !side_en[bank]);
  end

  a_idle_latency_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> !req_push);

  a_idle_latency_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> !lat_read);

  a_idle_coarse_ram_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> coarse_ram_en == '0);

  a_idle_position_operands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> !pos_operand_en);

  a_idle_weight_operands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> weight_operand_en == '0);

  a_idle_address_operands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_idle |-> !addr_operand_en);

endmodule

bind sgof_warp sgof_warp_chk #(
    .MAX_WIDTH(MAX_WIDTH)
) u_sgof_warp_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pass_start(pass_q.start),
    .pass_flush(pass_q.flush),
    .pass_cfg(pass_q.cfg),
    .port_start(pass.start),
    .port_cfg(pass.cfg),
    .active(active),
    .has_coarse(has_coarse),
    .wide(wide),
    .width_last(width_last),
    .height_last(height_last),
    .i2_base(i2_base),
    .i2_stride(i2_stride),
    .coarse_valid(coarse.valid),
    .coarse_ready(coarse.ready),
    .coarse_eol(coarse.eol),
    .coarse_eof(coarse.eof),
    .pix_valid(pix_valid),
    .pix_ready(pix_ready),
    .pix(pix),
    .pos_valid(pos_valid),
    .pos_ready(pos_ready),
    .pos(pos),
    .fill_push(fill_push),
    .fill_entry(fill_entry),
    .req_push(req_push),
    .req(req),
    .req_row(u_tag.held_row),
    .retire(u_data.retire),
    .lat_count(u_data.lat_count),
    .head_valid(u_data.head_valid),
    .held_valid(u_tag.held_valid),
    .pos_busy(u_pos.stage1_valid || u_pos.stage2_valid || pos_valid),
    .gen_busy(pix_valid || (active && !u_up.gen_done)),
    .fill_busy         (u_fill.queue_valid || u_fill.addr1_valid || u_fill.addr2_valid || u_fill.addr3_valid
                        || fill.req_valid || u_fill.track_valid || u_fill.beat_valid || u_fill.bank_we_o),
    .interp_busy(u_data.stage_valid != '0),
    .cache_en({
      u_data.g_bank[3].cache_en,
      u_data.g_bank[2].cache_en,
      u_data.g_bank[1].cache_en,
      u_data.g_bank[0].cache_en
    }),
    .side_en({
      u_data.g_bank[3].side_en, u_data.g_bank[2].side_en, u_data.g_bank[1].side_en, u_data.g_bank[0].side_en
    }),
    .lat_read(u_data.lat_read),
    .coarse_ram_en({
      u_up.g_row[1].ram_we || u_up.g_row[1].ram_re, u_up.g_row[0].ram_we || u_up.g_row[0].ram_re
    }),
    .pos_operand_en(u_pos.stage1_advance && pix_valid),
    .weight_operand_en({u_data.stage_valid[1], u_data.stage_valid[0]}),
    .addr_operand_en(u_fill.queue_pop),
    .fill_req_valid(fill.req_valid),
    .fill_req_ready(fill.req_ready),
    .fill_req_addr(fill.req_addr),
    .fill_req_beats(fill.req_beats),
    .fill_rsp_valid(fill.rsp_valid),
    .fill_rsp_ready(fill.rsp_ready),
    .fill_rsp_last(fill.rsp_last),
    .beat_valid(u_fill.beat_valid),
    .beat_taken(u_fill.track_valid),
    .beat_last(u_fill.beat_last),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_sample(out.sample)
);
