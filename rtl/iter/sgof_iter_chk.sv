// =============================================================================
// sgof_iter_chk.sv : stage chain, head and credit assertions
// =============================================================================

module sgof_iter_chk
  import sgof_pkg::*;
#(
    parameter int unsigned NUM_STAGES = DefaultNumStages
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input pass_cfg_t                  cfg,
    input logic                       pass_start,
    input logic                       pass_flush,
    input logic                       in_valid,
    input beat_t                      in_beat,
    input logic                       flow_in_valid,
    input logic                       flow_in_ready,
    input logic                       flow_in_eol,
    input logic                       flow_in_eof,
    input logic                       rec_in_valid,
    input logic                       rec_in_ready,
    input logic                       rec_in_eol,
    input logic                       rec_in_eof,
    input logic                       flow_out_valid,
    input logic                       flow_out_ready,
    input logic                       credit_ok_i,
    input logic                       credit_take_o,
    input logic                       head_valid_q,
    input beat_t                      head_beat_q,
    input logic      [NUM_STAGES-1:0] active,
    input logic                       stage_in_valid [NUM_STAGES],
    input beat_t                      stage_in_beat  [NUM_STAGES],
    input logic                       stage_out_valid[NUM_STAGES],
    input beat_t                      stage_out_beat [NUM_STAGES]
);

  logic        level_pass;
  logic [31:0] pixels;
  logic [31:0] pads;
  logic [31:0] taken_q;
  logic [31:0] pads_sent_q;
  logic [31:0] written_q;
  logic [31:0] last_pixels_q;
  logic [31:0] last_pads_q;
  logic        last_later_q;
  logic        last_level_q;
  logic        last_flushed_q;
  logic        admit_last;

  assign level_pass = (cfg.kind == PassFirst) || (cfg.kind == PassLater);
  assign pixels     = 32'(cfg.width) * 32'(cfg.height);
  assign pads       = 32'(cfg.active_stages) * (32'(cfg.width) + 32'd1);
  assign admit_last = (taken_q + 32'd1 == pixels);

  // ---------------------------------------------------------------------------
  // Per-pass counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q        <= '0;
      pads_sent_q    <= '0;
      written_q      <= '0;
      last_pixels_q  <= '0;
      last_pads_q    <= '0;
      last_later_q   <= 1'b0;
      last_level_q   <= 1'b0;
      last_flushed_q <= 1'b0;
    end else if (pass_start) begin
      taken_q        <= '0;
      pads_sent_q    <= '0;
      written_q      <= '0;
      last_pixels_q  <= pixels;
      last_pads_q    <= pads;
      last_later_q   <= (cfg.kind == PassLater);
      last_level_q   <= level_pass;
      last_flushed_q <= 1'b0;
    end else begin
      taken_q     <= taken_q + 32'(credit_take_o);
      pads_sent_q <= pads_sent_q + 32'(head_valid_q && head_beat_q.pad);
      written_q   <= written_q + 32'(flow_out_valid);
      if (pass_flush) begin
        last_flushed_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission and credit
  // ---------------------------------------------------------------------------
  a_take_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take_o |-> credit_ok_i);

  a_take_pops_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_take_o == (flow_in_valid && flow_in_ready && rec_in_valid && rec_in_ready));

  a_ready_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_in_ready == rec_in_ready);

  a_take_later_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_take_o |-> (cfg.kind == PassLater) && (taken_q < pixels));

  a_row_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_take_o |-> (flow_in_eol == rec_in_eol)
      && (flow_in_eol == ((taken_q % 32'(cfg.width)) == 32'(cfg.width) - 32'd1)));

  a_frame_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_take_o |-> (flow_in_eof == admit_last) && (rec_in_eof == admit_last));

  a_pads_after_pixels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q && head_beat_q.pad |-> (taken_q == pixels) && (pads_sent_q < pads));

  a_pass_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start && last_later_q && !last_flushed_q
      |-> (taken_q == last_pixels_q) && (pads_sent_q == last_pads_q));

  // ---------------------------------------------------------------------------
  // Stage chain
  // ---------------------------------------------------------------------------
  a_quiet_outside_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> (active == '0) && !flow_in_ready);

  a_first_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cfg.kind == PassFirst) && active[0]
      |-> (stage_in_valid[0] == in_valid) && (!in_valid || (stage_in_beat[0] == in_beat)));

  a_later_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cfg.kind == PassLater) && active[0]
      |-> (stage_in_valid[0] == head_valid_q)
      && (!head_valid_q || (stage_in_beat[0] == head_beat_q)));

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    a_inactive_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !active[stage] |-> !stage_in_valid[stage]);

    if (stage > 0) begin : g_chain
      a_chain_exact :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          active[stage] |-> (stage_in_valid[stage] == stage_out_valid[stage-1])
          && (!stage_in_valid[stage] || (stage_in_beat[stage] == stage_out_beat[stage-1])));
    end

  end

  // ---------------------------------------------------------------------------
  // Flow output
  // ---------------------------------------------------------------------------
  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_out_valid |-> flow_out_ready);

  a_written_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_out_valid |-> (written_q < pixels));

  a_written_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start && last_level_q && !last_flushed_q |-> (written_q == last_pixels_q));

endmodule

bind sgof_iter sgof_iter_chk #(
    .NUM_STAGES(NUM_STAGES)
) u_sgof_iter_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (cfg),
    .pass_start     (pass_start),
    .pass_flush     (pass_flush),
    .in_valid       (in.valid),
    .in_beat        (in.beat),
    .flow_in_valid  (flow_in.valid),
    .flow_in_ready  (flow_in.ready),
    .flow_in_eol    (flow_in.eol),
    .flow_in_eof    (flow_in.eof),
    .rec_in_valid   (rec_in.valid),
    .rec_in_ready   (rec_in.ready),
    .rec_in_eol     (rec_in.eol),
    .rec_in_eof     (rec_in.eof),
    .flow_out_valid (flow_out.valid),
    .flow_out_ready (flow_out.ready),
    .credit_ok_i    (credit_ok_i),
    .credit_take_o  (credit_take_o),
    .head_valid_q   (head_valid_q),
    .head_beat_q    (head_beat_q),
    .active         (active),
    .stage_in_valid (stage_in_valid),
    .stage_in_beat  (stage_in_beat),
    .stage_out_valid(stage_out_valid),
    .stage_out_beat (stage_out_beat)
);
