// =============================================================================
// sgof_warp.sv : initial flow and warped I2 samples
// =============================================================================

module sgof_warp
  import sgof_pkg::*;
  import sgof_warp_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = DefaultMaxWidth
) (
    input logic              clk_i,
    input logic              rst_ni,
          sgof_pass_if.unit  pass,
          sgof_stream_if.dst coarse,
          sgof_fill_if.cache fill,
          sgof_warp_if.src   out
);

  localparam int unsigned NumLines = (2 * ((MAX_WIDTH + 1) / 2) + 63) / 64;
  localparam int unsigned LineIdxW = (NumLines > 1) ? $clog2(NumLines) : 1;
  localparam int unsigned BankAddrW = SlotW - 1 + LineIdxW + 1;

  // ---------------------------------------------------------------------------
  // Pass control register
  // ---------------------------------------------------------------------------
  // The unit runs one cycle behind the sequencer. The coarse input buffer
  // opens from the next state of the first-pass flag, so that its ready is a
  // flop that rises with the registered start.
  sgof_pass_if pass_q ();

  logic inputs_open;
  logic coarse_open;

  sgof_pass_reg #(
      .OpenKind(PassFirst)
  ) u_pass_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in    (pass),
      .out   (pass_q),
      .open_o(inputs_open)
  );

  assign coarse_open = inputs_open && pass.cfg.has_coarse;

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  logic             active;
  logic             clear;
  logic             has_coarse;
  logic             wide;
  logic [ DimW-1:0] width_last;
  logic [ DimW-1:0] height_last;
  logic [ DimW-1:0] coarse_width_last;
  logic [ DimW-1:0] coarse_height_last;
  logic [AddrW-1:0] i2_base;
  logic [AddrW-1:0] i2_stride;

  assign clear = pass_q.start || pass_q.flush;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_q.flush) begin
      active <= 1'b0;
    end else if (pass_q.start) begin
      active <= (pass_q.cfg.kind == PassFirst);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      has_coarse         <= 1'b0;
      wide               <= 1'b0;
      width_last         <= '0;
      height_last        <= '0;
      coarse_width_last  <= '0;
      coarse_height_last <= '0;
      i2_base            <= '0;
      i2_stride          <= '0;
    end else if (pass_q.start) begin
      has_coarse         <= pass_q.cfg.has_coarse;
      wide               <= (pass_q.cfg.level != '0);
      width_last         <= pass_q.cfg.width - DimW'(1);
      height_last        <= pass_q.cfg.height - DimW'(1);
      coarse_width_last  <= pass_q.cfg.coarse_width - DimW'(1);
      coarse_height_last <= pass_q.cfg.coarse_height - DimW'(1);
      i2_base            <= pass_q.cfg.i2_base;
      i2_stride          <= pass_q.cfg.i2_stride;
    end
  end

  // ---------------------------------------------------------------------------
  // Initial flow
  // ---------------------------------------------------------------------------
  logic      pix_valid;
  logic      pix_ready;
  warp_pix_t pix;

  sgof_warp_up #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_up (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear),
      .flush_i             (pass_q.flush),
      .open_i              (coarse_open),
      .active_i            (active),
      .has_coarse_i        (has_coarse),
      .width_last_i        (width_last),
      .height_last_i       (height_last),
      .coarse_width_last_i (coarse_width_last),
      .coarse_height_last_i(coarse_height_last),
      .coarse_valid_i      (coarse.valid),
      .coarse_ready_o      (coarse.ready),
      .coarse_data_i       (coarse.data[FlowWordW-1:0]),
      .out_valid_o         (pix_valid),
      .out_ready_i         (pix_ready),
      .out_pix_o           (pix)
  );

  // ---------------------------------------------------------------------------
  // Sample positions
  // ---------------------------------------------------------------------------
  logic      pos_valid;
  logic      pos_ready;
  warp_pos_t pos;

  sgof_warp_pos u_pos (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .width_last_i (width_last),
      .height_last_i(height_last),
      .in_valid_i   (pix_valid),
      .in_ready_o   (pix_ready),
      .in_pix_i     (pix),
      .out_valid_o  (pos_valid),
      .out_ready_i  (pos_ready),
      .out_pos_o    (pos)
  );

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------
  logic         fill_room;
  logic         fill_push;
  fill_entry_t  fill_entry;
  logic         req_push;
  warp_req_t    req;
  logic         retire;
  warp_retire_t retire_lines;

  sgof_warp_tag #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_tag (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .width_last_i  (width_last),
      .wide_i        (wide),
      .in_valid_i    (pos_valid),
      .in_ready_o    (pos_ready),
      .in_pos_i      (pos),
      .fill_room_i   (fill_room),
      .fill_push_o   (fill_push),
      .fill_entry_o  (fill_entry),
      .req_push_o    (req_push),
      .req_o         (req),
      .retire_i      (retire),
      .retire_lines_i(retire_lines)
  );

  // ---------------------------------------------------------------------------
  // Line and side fills
  // ---------------------------------------------------------------------------
  logic                 bank_we;
  logic [ BankSelW-1:0] bank_sel;
  logic [BankAddrW-1:0] bank_addr;
  logic                 bank_side;
  logic [  LatPtrW-1:0] side_addr;
  logic [ AxiDataW-1:0] bank_wdata;
  logic [ FillSeqW-1:0] fills_done;

  sgof_warp_fill #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .seq_flush_i (pass.flush),
      .i2_base_i   (i2_base),
      .i2_stride_i (i2_stride),
      .push_i      (fill_push),
      .entry_i     (fill_entry),
      .room_o      (fill_room),
      .req_valid_o (fill.req_valid),
      .req_ready_i (fill.req_ready),
      .req_addr_o  (fill.req_addr),
      .req_beats_o (fill.req_beats),
      .rsp_valid_i (fill.rsp_valid),
      .rsp_ready_o (fill.rsp_ready),
      .rsp_data_i  (fill.rsp_data),
      .rsp_last_i  (fill.rsp_last),
      .bank_we_o   (bank_we),
      .bank_sel_o  (bank_sel),
      .bank_addr_o (bank_addr),
      .bank_side_o (bank_side),
      .side_addr_o (side_addr),
      .bank_wdata_o(bank_wdata),
      .fills_done_o(fills_done)
  );

  // ---------------------------------------------------------------------------
  // Data stage
  // ---------------------------------------------------------------------------
  sgof_warp_data #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .req_push_i    (req_push),
      .req_i         (req),
      .retire_o      (retire),
      .retire_lines_o(retire_lines),
      .fills_done_i  (fills_done),
      .bank_we_i     (bank_we),
      .bank_sel_i    (bank_sel),
      .bank_addr_i   (bank_addr),
      .bank_side_i   (bank_side),
      .side_addr_i   (side_addr),
      .bank_wdata_i  (bank_wdata),
      .out_valid_o   (out.valid),
      .out_ready_i   (out.ready),
      .out_sample_o  (out.sample)
  );

endmodule
