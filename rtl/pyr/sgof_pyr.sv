// =============================================================================
// sgof_pyr.sv : pyramid of the new frame, cascaded stages
// =============================================================================

module sgof_pyr
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_pass_if.unit  pass,
    sgof_stream_if.dst src,
    sgof_wr_if.src     lvl1,
    sgof_wr_if.src     lvl2,
    sgof_wr_if.src     lvl3
);

  localparam int unsigned Channels = MaxLevels - 1;
  localparam int unsigned Stages = PYR_LEVELS - 1;

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  // Pass control, the frame stream and the credit returns are registered on
  // entry. A late credit return only holds an element back for a cycle.
  sgof_pass_if   pass_q ();
  sgof_stream_if src_q ();

  logic                src_open;
  logic [Channels-1:0] lvl_credit_ret_q;

  sgof_pass_reg #(
      .OpenKind(PassPyr)
  ) u_pass_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in    (pass),
      .out   (pass_q),
      .open_o(src_open)
  );

  sgof_stream_skid u_src_skid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (pass_q.flush),
      .enable_i(src_open),
      .in      (src),
      .out     (src_q)
  );

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  logic                        pass_start;
  logic                        pass_flush;
  logic                        pyr_pass;
  logic [       2:0]           builds;
  logic [Channels:0][DimW-1:0] level_width;
  logic [Channels:0][DimW-1:0] level_height;

  assign pass_start      = pass_q.start;
  assign pass_flush      = pass_q.flush;
  assign pyr_pass        = (pass_q.cfg.kind == PassPyr);
  assign builds          = pass_q.cfg.pyr_builds;
  assign level_width[0]  = pass_q.cfg.width;
  assign level_height[0] = pass_q.cfg.height;

  for (genvar level = 0; level < Channels; level++) begin : g_geometry
    assign level_width[level+1]  = half_up(level_width[level]);
    assign level_height[level+1] = DimW'(({1'b0, level_height[level]} + (DimW + 1)'(1)) >> 1);
  end

  // ---------------------------------------------------------------------------
  // Flat channel views
  // ---------------------------------------------------------------------------
  logic                   src_valid;
  logic                   src_ready;
  logic                   src_eol;
  logic                   src_eof;
  logic    [Channels-1:0] lvl_valid;
  sample_t [Channels-1:0] lvl_data;
  logic    [Channels-1:0] lvl_ready;
  logic    [Channels-1:0] lvl_credit_ret;

  assign src_valid         = src_q.valid;
  assign src_eol           = src_q.eol;
  assign src_eof           = src_q.eof;
  assign src_q.ready       = src_ready;

  assign lvl1.valid        = lvl_valid[0];
  assign lvl1.data         = ElemW'(lvl_data[0]);
  assign lvl2.valid        = lvl_valid[1];
  assign lvl2.data         = ElemW'(lvl_data[1]);
  assign lvl3.valid        = lvl_valid[2];
  assign lvl3.data         = ElemW'(lvl_data[2]);
  assign lvl_ready[0]      = lvl1.ready;
  assign lvl_ready[1]      = lvl2.ready;
  assign lvl_ready[2]      = lvl3.ready;
  assign lvl_credit_ret[0] = lvl_credit_ret_q[0];
  assign lvl_credit_ret[1] = lvl_credit_ret_q[1];
  assign lvl_credit_ret[2] = lvl_credit_ret_q[2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lvl_credit_ret_q <= '0;
    end else begin
      lvl_credit_ret_q <= {lvl3.credit_ret, lvl2.credit_ret, lvl1.credit_ret};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage cascade
  // ---------------------------------------------------------------------------
  // Stage l reads level l and writes level l+1. stage_open is high when the
  // stage takes an element in this cycle or is not built in this pass.
  logic    [Channels-1:0] stage_open;
  logic    [Channels-1:0] next_open;
  logic    [Channels-1:0] out_valid;
  logic    [Channels-1:0] out_ready;
  sample_t [Channels-1:0] out_data;
  logic    [Channels-1:0] stage_busy;
  logic    [Channels-1:0] credit_ok;
  logic    [Channels-1:0] send;
  logic                   busy;

  // With no level to build, the frame is read and dropped so that the pass ends.
  assign src_ready = pyr_pass && stage_open[0];

  for (genvar level = 0; level < Channels; level++) begin : g_stage
    if (level < Stages) begin : g_built
      // Stage 0 takes the frame bytes, the others the samples of the level above
      localparam int unsigned InW = (level == 0) ? PixW : SampleW;

      logic           build;
      logic           in_valid;
      logic           in_ready;
      logic [InW-1:0] in_data;

      assign build             = pyr_pass && (level < int'(builds));
      assign stage_open[level] = !build || in_ready;

      if (level == 0) begin : g_head
        assign in_valid = src_valid;
        assign in_data  = src_q.data[PixW-1:0];
      end else begin : g_tail
        assign in_valid = out_valid[level-1] && credit_ok[level-1];
        assign in_data  = out_data[level-1];
      end

      sgof_pyr_stage #(
          .MaxWidth((MAX_WIDTH + (1 << level) - 1) >> level),
          .InW     (InW)
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .start_i    (pass_start),
          .flush_i    (pass_flush),
          .build_i    (build),
          .width_i    (level_width[level]),
          .height_i   (level_height[level]),
          .in_valid_i (in_valid),
          .in_ready_o (in_ready),
          .in_data_i  (in_data),
          .out_valid_o(out_valid[level]),
          .out_ready_i(out_ready[level]),
          .out_data_o (out_data[level]),
          .busy_o     (stage_busy[level])
      );

    end else begin : g_absent

      assign stage_open[level] = 1'b1;
      assign out_valid[level]  = 1'b0;
      assign out_data[level]   = '0;
      assign stage_busy[level] = 1'b0;

    end

    // An element leaves a stage only when its channel has a credit and the
    // next stage, when built, takes it in the same cycle.
    if (level + 1 < int'(Channels)) begin : g_next
      assign next_open[level] = stage_open[level+1];
    end else begin : g_last
      assign next_open[level] = 1'b1;
    end

    assign out_ready[level] = credit_ok[level] && next_open[level];
    assign send[level]      = out_valid[level] && out_ready[level];
  end

  // ---------------------------------------------------------------------------
  // Write channels and credits
  // ---------------------------------------------------------------------------
  logic [Channels-1:0][CreditW-1:0] credits;

  for (genvar level = 0; level < Channels; level++) begin : g_channel
    assign credit_ok[level] = (credits[level] != '0);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start || pass_flush) begin
        credits[level]   <= CreditW'(WrCredits);
        lvl_valid[level] <= 1'b0;
      end else begin
        credits[level]   <= credits[level] - CreditW'(send[level]) + CreditW'(lvl_credit_ret[level]);
        lvl_valid[level] <= send[level];
      end
    end

    always_ff @(posedge clk_i) begin
      if (send[level]) begin
        lvl_data[level] <= out_data[level];
      end
    end
  end

  assign busy = (|stage_busy) || (|lvl_valid);

endmodule
