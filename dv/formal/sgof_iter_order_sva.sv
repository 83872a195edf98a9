// =============================================================================
// sgof_iter_order_sva.sv : simulation assertions of pixel order out of a pass
// =============================================================================

// Keeps every record the pass takes in, so each beat that leaves a stage is
// compared with the record of the pixel that must leave next. The unit takes
// its pass control through a register, and its stream inputs may take an
// element in the registered start cycle, which is counted.
module sgof_iter_order_sva
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input pass_cfg_t             cfg,
    input logic                  pass_start,
    input logic                  pass_flush,
    input logic                  in_valid,
    input beat_t                 in_beat,
    input logic                  rec_in_valid,
    input logic                  rec_in_ready,
    input logic      [ElemW-1:0] rec_in_data,
    input logic                  stage_out_valid[NUM_STAGES],
    input beat_t                 stage_out_beat [NUM_STAGES],
    input logic                  flow_out_valid,
    input logic      [ElemW-1:0] flow_out_data
);

  localparam int unsigned MaxPixels = MAX_WIDTH * 64;
  localparam int unsigned IndexW = $clog2(MaxPixels) + 1;

  logic           first_pass;
  logic           later_pass;
  logic    [31:0] pixels;
  logic           open_q;
  logic    [31:0] taken_q;
  logic    [31:0] written_q;
  logic    [31:0] last_pixels_q;
  logic    [ 3:0] last_active_q;
  logic           last_open_q;
  logic           take;
  record_t        take_rec;
  record_t        records_q     [MaxPixels];

  assign first_pass = (cfg.kind == PassFirst);
  assign later_pass = (cfg.kind == PassLater);
  assign pixels     = 32'(cfg.width) * 32'(cfg.height);
  assign take       = first_pass ? (in_valid && !in_beat.pad) : (later_pass && rec_in_valid && rec_in_ready);
  assign take_rec   = first_pass ? in_beat.rec : record_t'(rec_in_data[RecordW-1:0]);

  // ---------------------------------------------------------------------------
  // Records taken in
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_flush) begin
      open_q <= 1'b0;
    end else if (pass_start) begin
      open_q <= first_pass || later_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      written_q     <= '0;
      last_pixels_q <= '0;
      last_active_q <= '0;
      last_open_q   <= 1'b0;
    end else if (pass_start) begin
      if (take) begin
        records_q[0] <= take_rec;
      end
      taken_q       <= 32'(take);
      written_q     <= '0;
      last_pixels_q <= pixels;
      last_active_q <= cfg.active_stages;
      last_open_q   <= first_pass || later_pass;
    end else begin
      if (take && (taken_q < MaxPixels)) begin
        records_q[IndexW'(taken_q)] <= take_rec;
      end
      taken_q   <= taken_q + 32'(take);
      written_q <= written_q + 32'(flow_out_valid);
      if (pass_flush) begin
        last_open_q <= 1'b0;
      end
    end
  end

  a_frame_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start |-> (pixels <= MaxPixels));

  // ---------------------------------------------------------------------------
  // Stage outputs
  // ---------------------------------------------------------------------------
  logic       real_beat [NUM_STAGES];
  logic       last_real;
  flow_word_t last_flow;

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    logic        pad_beat;
    logic        active;
    logic [31:0] real_q;

    assign real_beat[stage] = stage_out_valid[stage] && !stage_out_beat[stage].pad;
    assign pad_beat         = stage_out_valid[stage] && stage_out_beat[stage].pad;
    assign active           = (cfg.active_stages > 4'(stage));

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start) begin
        real_q <= '0;
      end else begin
        real_q <= real_q + 32'(real_beat[stage]);
      end
    end

    a_out_in_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_out_valid[stage] |-> open_q && active);

    a_out_raster :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        real_beat[stage] |-> (real_q < taken_q)
        && (stage_out_beat[stage].rec == records_q[IndexW'(real_q)]));

    a_pads_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pad_beat |-> (real_q == pixels));

    a_out_all :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pass_start && last_open_q && (last_active_q > 4'(stage)) |-> (real_q == last_pixels_q));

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

  a_write_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_real && !pass_flush |=> flow_out_valid && (flow_out_data == ElemW'($past(
      last_flow
  ))));

  a_write_caused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_out_valid |-> $past(last_real && !pass_flush));

  a_write_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_out_valid |-> (written_q < pixels));

  a_write_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_start && last_open_q |-> (written_q == last_pixels_q));

endmodule

bind sgof_iter sgof_iter_order_sva #(
    .MAX_WIDTH (MAX_WIDTH),
    .NUM_STAGES(NUM_STAGES)
) u_sgof_iter_order_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (u_head.cfg),
    .pass_start     (u_head.pass_start),
    .pass_flush     (u_head.pass_flush),
    .in_valid       (in.valid),
    .in_beat        (in.beat),
    .rec_in_valid   (rec_in.valid),
    .rec_in_ready   (rec_in.ready),
    .rec_in_data    (rec_in.data),
    .stage_out_valid(stage_out_valid),
    .stage_out_beat (stage_out_beat),
    .flow_out_valid (flow_out.valid),
    .flow_out_data  (flow_out.data)
);
