// =============================================================================
// sgof_iter_order_prop.sv : formal check of pixel order out of a pass
// =============================================================================

// The harness picks one watched pixel per pass and tags its record, so the tag
// that leaves a stage names the pixel that left. The pick is free, so the
// check holds for every pixel. Pass state comes from the harness.
module sgof_iter_order_prop
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 16,
    parameter int unsigned MAX_HEIGHT = 3,
    parameter int unsigned NUM_STAGES = DefaultNumStages
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input pass_cfg_t             cfg,
    input logic                  pass_start,
    input logic                  pass_flush,
    input logic                  stage_out_valid[NUM_STAGES],
    input beat_t                 stage_out_beat [NUM_STAGES],
    input logic                  flow_out_valid,
    input logic      [ElemW-1:0] flow_out_data
);

  localparam int unsigned CountW = $clog2((MAX_WIDTH + 1) * (MAX_HEIGHT + NUM_STAGES) + 1);

  logic              open;
  logic              drained;
  logic [CountW-1:0] pixels;
  logic [CountW-1:0] watch;
  logic [CountW-1:0] written_q;

  assign open    = sgof_iter_formal_top.steady;
  assign drained = open && sgof_iter_formal_top.drained;
  assign pixels  = sgof_iter_formal_top.pixels;
  assign watch   = sgof_iter_formal_top.watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start) begin
      written_q <= '0;
    end else begin
      written_q <= written_q + CountW'(flow_out_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage outputs
  // ---------------------------------------------------------------------------
  logic              real_beat[NUM_STAGES];
  logic [CountW-1:0] real_q   [NUM_STAGES];

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    logic pad_beat;
    logic active;

    assign real_beat[stage] = stage_out_valid[stage] && !stage_out_beat[stage].pad;
    assign pad_beat         = stage_out_valid[stage] && stage_out_beat[stage].pad;
    assign active           = (cfg.active_stages > 4'(stage));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start) begin
        real_q[stage] <= '0;
      end else begin
        real_q[stage] <= real_q[stage] + CountW'(real_beat[stage]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (!stage_out_valid[stage] || (open && active));
        assert (!real_beat[stage] || (real_q[stage] < pixels));
        assert (!real_beat[stage] || (stage_out_beat[stage].rec[0] == (real_q[stage] == watch)));
        assert (!pad_beat || (real_q[stage] == pixels));
        assert (!drained || !active || (real_q[stage] == pixels));

        // Helper: pixels out so far match the pipeline state
        assert (!open || (real_q[stage] == sgof_iter_formal_top.stage_out_real[stage]));
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Flow words into W0
  // ---------------------------------------------------------------------------
  logic                    last_real;
  flow_word_t              last_flow;
  logic       [CountW-1:0] last_count;

  always_comb begin
    last_real  = 1'b0;
    last_flow  = '0;
    last_count = '0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      if (cfg.active_stages == 4'(stage + 1)) begin
        last_real  = real_beat[stage];
        last_flow  = stage_out_beat[stage].flow;
        last_count = real_q[stage];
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

      // Helper: every word written has left the last stage
      assert (!open || (written_q + CountW'(flow_out_valid) == last_count));
    end
  end

  // ---------------------------------------------------------------------------
  // End of a pass
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (drained && (cfg.kind == PassFirst) && (32'(cfg.active_stages) == NUM_STAGES));
      cover (drained && (cfg.kind == PassLater) && (32'(cfg.active_stages) == NUM_STAGES));
    end
  end

endmodule

bind sgof_iter sgof_iter_order_prop #(
    .MAX_WIDTH (MAX_WIDTH),
    .NUM_STAGES(NUM_STAGES)
) u_sgof_iter_order_prop (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (u_head.cfg),
    .pass_start     (u_head.pass_start),
    .pass_flush     (u_head.pass_flush),
    .stage_out_valid(stage_out_valid),
    .stage_out_beat (stage_out_beat),
    .flow_out_valid (flow_out.valid),
    .flow_out_data  (flow_out.data)
);
