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
    input logic                       flow_credit_ok,
    input logic                       flow_credit_take,
    input logic                       admit,
    input logic                       send_pad,
    input logic      [           1:0] head_state,
    input logic      [NUM_STAGES-1:0] active,
    input logic                       stage_in_valid  [NUM_STAGES],
    input beat_t                      stage_in_beat   [NUM_STAGES],
    input logic                       stage_out_valid [NUM_STAGES],
    input beat_t                      stage_out_beat  [NUM_STAGES]
);

  localparam logic [1:0] HeadPixels = 2'd1;
  localparam logic [1:0] HeadPads = 2'd2;

  logic        level_pass;
  logic        later_pass;
  logic [31:0] pixels;
  logic [31:0] pads;
  logic [31:0] flow_first;
  logic [31:0] admitted_q;
  logic [31:0] pads_sent_q;
  logic [31:0] beats_q;
  logic [31:0] takes_q;
  logic [31:0] written_q;
  logic [31:0] last_pixels_q;
  logic [31:0] last_pads_q;
  logic        last_later_q;
  logic        last_level_q;
  logic        last_flushed_q;
  logic        admit_last;
  logic        beat;
  logic        flow_window;
  logic        credit_clear;

  assign level_pass   = (cfg.kind == PassFirst) || (cfg.kind == PassLater);
  assign later_pass   = (cfg.kind == PassLater);
  assign pixels       = 32'(cfg.width) * 32'(cfg.height);
  assign pads         = 32'(cfg.active_stages) * (32'(cfg.width) + 32'd1);
  assign flow_first   = pads;
  assign admit_last   = (admitted_q + 32'd1 == pixels);
  assign beat         = admit || send_pad;
  assign flow_window  = later_pass && (beats_q >= flow_first) && (beats_q < flow_first + pixels);
  assign credit_clear = !flow_window || flow_credit_ok;

  // ---------------------------------------------------------------------------
  // Per-pass counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      admitted_q     <= '0;
      pads_sent_q    <= '0;
      beats_q        <= '0;
      takes_q        <= '0;
      written_q      <= '0;
      last_pixels_q  <= '0;
      last_pads_q    <= '0;
      last_later_q   <= 1'b0;
      last_level_q   <= 1'b0;
      last_flushed_q <= 1'b0;
    end else if (pass_start) begin
      admitted_q     <= '0;
      pads_sent_q    <= '0;
      beats_q        <= '0;
      takes_q        <= '0;
      written_q      <= '0;
      last_pixels_q  <= pixels;
      last_pads_q    <= pads;
      last_later_q   <= later_pass;
      last_level_q   <= level_pass;
      last_flushed_q <= 1'b0;
    end else begin
      admitted_q  <= admitted_q + 32'(admit);
      pads_sent_q <= pads_sent_q + 32'(send_pad);
      beats_q     <= beats_q + 32'(beat);
      takes_q     <= takes_q + 32'(flow_credit_take);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_credit_take |-> flow_credit_ok);

  a_take_later_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_credit_take |-> later_pass);

  a_take_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
      later_pass |-> flow_credit_take == (beat && flow_window));

  a_admit_pops_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit == (flow_in_valid && flow_in_ready && rec_in_valid && rec_in_ready));

  a_ready_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_in_ready == rec_in_ready);

  a_ready_with_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_in_ready |-> flow_in_valid && rec_in_valid);

  a_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(admit && send_pad));

  a_beat_later_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> later_pass);

  a_admit_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> admitted_q < pixels);

  a_row_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> (flow_in_eol == rec_in_eol)
      && (flow_in_eol == ((admitted_q % 32'(cfg.width)) == 32'(cfg.width) - 32'd1)));

  a_frame_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> (flow_in_eof == admit_last) && (rec_in_eof == admit_last));

  a_pads_after_pixels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_pad |-> (admitted_q == pixels) && (beats_q < pixels + pads));

  // The head must not hold a beat that has its inputs and credit
  a_pixel_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
      head_state == HeadPixels && flow_in_valid && rec_in_valid && credit_clear |-> admit);

  a_pad_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
      head_state == HeadPads && credit_clear |-> send_pad);

  a_pass_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start && last_later_q && !last_flushed_q
      |-> (admitted_q == last_pixels_q) && (pads_sent_q == last_pads_q) && (takes_q == last_pixels_q));

  // ---------------------------------------------------------------------------
  // Stage chain
  // ---------------------------------------------------------------------------
  a_quiet_outside_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> (active == '0) && !flow_in_ready);

  // Every link of the chain is one register, cleared by a flush. The inputs
  // of each link are kept in the checker a cycle for the comparison.
  logic  link_open_q [NUM_STAGES];
  logic  link_valid_q[NUM_STAGES];
  beat_t link_beat_q [NUM_STAGES];
  logic  link_pad_q;

  always_ff @(posedge clk_i) begin
    link_pad_q <= send_pad;
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    logic  link_valid;
    beat_t link_beat;

    if (stage == 0) begin : g_head
      assign link_valid = (cfg.kind == PassFirst) ? in_valid : beat;
      assign link_beat  = in_beat;
    end else begin : g_chain
      assign link_valid = stage_out_valid[stage-1];
      assign link_beat  = stage_out_beat[stage-1];
    end

    always_ff @(posedge clk_i) begin
      link_open_q[stage]  <= rst_ni && active[stage] && !pass_flush;
      link_valid_q[stage] <= link_valid;
      link_beat_q[stage]  <= link_beat;
    end

    a_inactive_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !active[stage] |=> !stage_in_valid[stage]);

    a_flush_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_flush |=> !stage_in_valid[stage]);

    a_link_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_open_q[stage] |-> stage_in_valid[stage] == link_valid_q[stage]);

    if (stage == 0) begin : g_head_beat
      a_first_source :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          link_open_q[stage] && stage_in_valid[stage] && (cfg.kind == PassFirst)
          |-> stage_in_beat[stage] == link_beat_q[stage]);

      a_later_pad :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          link_open_q[stage] && stage_in_valid[stage] && (cfg.kind == PassLater)
          |-> stage_in_beat[stage].pad == link_pad_q);
    end else begin : g_chain_beat
      a_chain_exact :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          link_open_q[stage] && stage_in_valid[stage] |-> stage_in_beat[stage] == link_beat_q[stage]);
    end

  end

  // ---------------------------------------------------------------------------
  // Flow output
  // ---------------------------------------------------------------------------
  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_out_valid |-> flow_out_ready);

  a_written_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_out_valid |-> (written_q < pixels));

  // A later-pass flow word reaches W0 only against a credit taken for it
  a_write_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || pass_start || pass_flush)
      flow_out_valid && later_pass |-> takes_q > written_q);

  a_written_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start && last_level_q && !last_flushed_q |-> (written_q == last_pixels_q));

endmodule

bind sgof_iter_head sgof_iter_chk #(
    .NUM_STAGES(NUM_STAGES)
) u_sgof_iter_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg             (cfg),
    .pass_start      (pass_start),
    .pass_flush      (pass_flush),
    .in_valid        (in.valid),
    .in_beat         (in.beat),
    .flow_in_valid   (flow_q.valid),
    .flow_in_ready   (flow_q.ready),
    .flow_in_eol     (flow_q.eol),
    .flow_in_eof     (flow_q.eof),
    .rec_in_valid    (rec_q.valid),
    .rec_in_ready    (rec_q.ready),
    .rec_in_eol      (rec_q.eol),
    .rec_in_eof      (rec_q.eof),
    .flow_out_valid  (flow_out.valid),
    .flow_out_ready  (flow_out.ready),
    .flow_credit_ok  (flow_credit_ok),
    .flow_credit_take(flow_credit_take),
    .admit           (admit),
    .send_pad        (send_pad),
    .head_state      (head_state_q),
    .active          (active),
    .stage_in_valid  (chain_valid_q),
    .stage_in_beat   (chain_beat_q),
    .stage_out_valid (stage_out_valid),
    .stage_out_beat  (stage_out_beat)
);
