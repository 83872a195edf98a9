// =============================================================================
// sgof_iter_order_prop.sv : formal check of pixel order out of a pass
// =============================================================================

// Each pass picks one watched pixel. Its record carries a set tag bit (bit 0)
// and every other record of the pass a clear one, so the tag that leaves a
// stage names the pixel that left. The pick is free, so the check holds for
// every pixel.
module sgof_iter_order_prop
  import sgof_pkg::*;
#(
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned DRAIN      = 96
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input pass_cfg_t             cfg,
    input logic                  pass_start,
    input logic                  pass_flush,
    input logic                  in_valid,
    input beat_t                 in_beat,
    input logic                  flow_in_valid,
    input logic                  flow_in_ready,
    input logic                  rec_in_valid,
    input logic                  rec_in_ready,
    input logic      [ElemW-1:0] rec_in_data,
    input logic                  flow_credit_ok,
    input logic                  stage_out_valid[NUM_STAGES],
    input beat_t                 stage_out_beat [NUM_STAGES],
    input logic                  flow_out_valid,
    input logic      [ElemW-1:0] flow_out_data
);

  localparam int unsigned CountW = 2 * DimW;

  (* anyseq *)logic [CountW-1:0] watch_pick;

  logic              first_pass;
  logic              later_pass;
  logic [CountW-1:0] pixels;
  logic [CountW-1:0] total_beats;
  logic [CountW-1:0] watch_q;
  logic              open_q;
  logic [CountW-1:0] beats_q;
  logic [CountW-1:0] flows_q;
  logic [CountW-1:0] records_q;
  logic [CountW-1:0] written_q;
  logic [       7:0] quiet_q;
  logic              sent_all;
  logic              drained;

  assign first_pass  = (cfg.kind == PassFirst);
  assign later_pass  = (cfg.kind == PassLater);
  assign pixels      = CountW'(cfg.width) * CountW'(cfg.height);
  assign total_beats = pixels + CountW'(cfg.active_stages) * (CountW'(cfg.width) + CountW'(1));
  assign sent_all    = first_pass ? (beats_q == total_beats) : (flows_q == pixels) && (records_q == pixels);
  assign drained     = open_q && sent_all && (quiet_q == 8'(DRAIN));

  // ---------------------------------------------------------------------------
  // Pass counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_flush) begin
      open_q <= 1'b0;
    end else if (pass_start) begin
      open_q <= (cfg.kind == PassFirst) || (cfg.kind == PassLater);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_start) begin
      watch_q <= watch_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start) begin
      beats_q   <= '0;
      flows_q   <= '0;
      records_q <= '0;
      written_q <= '0;
      quiet_q   <= '0;
    end else begin
      beats_q   <= beats_q + CountW'(in_valid && first_pass);
      flows_q   <= flows_q + CountW'(flow_in_valid && flow_in_ready && later_pass);
      records_q <= records_q + CountW'(rec_in_valid && rec_in_ready && later_pass);
      written_q <= written_q + CountW'(flow_out_valid);

      // Later-pass pads wait for credit, so only cycles with credit count
      if (sent_all && !drained && (first_pass || flow_credit_ok)) begin
        quiet_q <= quiet_q + 8'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record tags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni && first_pass && in_valid && !in_beat.pad) begin
      assume (in_beat.rec[0] == (beats_q == watch_q));
    end
    if (rst_ni && later_pass && rec_in_valid) begin
      assume (rec_in_data[0] == (records_q == watch_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage outputs
  // ---------------------------------------------------------------------------
  logic       real_beat [NUM_STAGES];
  logic       last_real;
  flow_word_t last_flow;

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    logic              pad_beat;
    logic              active;
    logic [CountW-1:0] real_q;

    assign real_beat[stage] = stage_out_valid[stage] && !stage_out_beat[stage].pad;
    assign pad_beat         = stage_out_valid[stage] && stage_out_beat[stage].pad;
    assign active           = (cfg.active_stages > 4'(stage));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start) begin
        real_q <= '0;
      end else begin
        real_q <= real_q + CountW'(real_beat[stage]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (!stage_out_valid[stage] || (open_q && active));
        assert (!real_beat[stage] || (real_q < pixels));
        assert (!real_beat[stage] || (stage_out_beat[stage].rec[0] == (real_q == watch_q)));
        assert (!pad_beat || (real_q == pixels));
        assert (!drained || !active || (real_q == pixels));
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Flow words into W0
  // ---------------------------------------------------------------------------
  always_comb begin
    last_real = 1'b0;
    last_flow = '0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      if (cfg.active_stages == 4'(stage + 1)) begin
        last_real = real_beat[stage];
        last_flow = stage_out_beat[stage].flow;
      end
    end
  end

  logic       write_q;
  flow_word_t write_flow_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= last_real && !pass_flush;
    end
    write_flow_q <= last_flow;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (flow_out_valid == write_q);
      assert (!flow_out_valid || (flow_out_data == ElemW'(write_flow_q)));
      assert (!flow_out_valid || (written_q < pixels));
      assert (!drained || (written_q == pixels));
    end
  end

endmodule

bind sgof_iter sgof_iter_order_prop #(
    .NUM_STAGES(NUM_STAGES)
) u_sgof_iter_order_prop (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (cfg),
    .pass_start     (pass_start),
    .pass_flush     (pass_flush),
    .in_valid       (in.valid),
    .in_beat        (in.beat),
    .flow_in_valid  (flow_in.valid),
    .flow_in_ready  (flow_in.ready),
    .rec_in_valid   (rec_in.valid),
    .rec_in_ready   (rec_in.ready),
    .rec_in_data    (rec_in.data),
    .flow_credit_ok (flow_credit_ok_i),
    .stage_out_valid(stage_out_valid),
    .stage_out_beat (stage_out_beat),
    .flow_out_valid (flow_out.valid),
    .flow_out_data  (flow_out.data)
);
