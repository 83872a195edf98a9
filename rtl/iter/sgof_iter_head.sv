// =============================================================================
// sgof_iter_head.sv : later-pass head, stage chain and output select
// =============================================================================

module sgof_iter_head
  import sgof_pkg::*;
#(
    parameter int unsigned NUM_STAGES = DefaultNumStages
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_pass_if.unit pass,

    sgof_beat_if.dst   in,
    sgof_stream_if.dst flow_in,
    sgof_stream_if.dst rec_in,
    sgof_wr_if.src     flow_out,

    input  logic flow_credit_ok_i,
    output logic flow_credit_take_o,

    // Stage chain
    output logic              stage_in_valid_o [NUM_STAGES],
    output beat_t             stage_in_beat_o  [NUM_STAGES],
    output logic  [IterW-1:0] iteration_o      [NUM_STAGES],
    input  logic              stage_out_valid_i[NUM_STAGES],
    input  beat_t             stage_out_beat_i [NUM_STAGES]
);

  typedef enum logic [1:0] {
    HeadIdle   = 2'd0,
    HeadPixels = 2'd1,
    HeadPads   = 2'd2
  } head_state_e;

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  // Every input enters through a flop and every output leaves from one. The
  // credit grant reaches the head a cycle late and the take leaves a cycle
  // late, and the router keeps a reserve of credits for both.
  sgof_pass_if pass_q ();
  sgof_stream_if flow_q ();
  sgof_stream_if rec_q ();

  logic inputs_open;
  logic flow_credit_ok;
  logic flow_credit_take;

  sgof_pass_reg #(
      .OpenKind(PassLater)
  ) u_pass_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in    (pass),
      .out   (pass_q),
      .open_o(inputs_open)
  );

  sgof_stream_skid u_flow_skid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (pass_q.flush),
      .enable_i(inputs_open),
      .in      (flow_in),
      .out     (flow_q)
  );

  sgof_stream_skid u_rec_skid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (pass_q.flush),
      .enable_i(inputs_open),
      .in      (rec_in),
      .out     (rec_q)
  );

  // A take in the flush cycle is dropped, as the router clears its counter
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flow_credit_ok     <= 1'b0;
      flow_credit_take_o <= 1'b0;
    end else begin
      flow_credit_ok     <= flow_credit_ok_i;
      flow_credit_take_o <= flow_credit_take && !pass_q.flush;
    end
  end

  pass_cfg_t cfg;
  logic      pass_start;
  logic      pass_flush;
  logic      first_pass;
  logic      later_pass;

  assign cfg        = pass_q.cfg;
  assign pass_start = pass_q.start;
  assign pass_flush = pass_q.flush;
  assign first_pass = (cfg.kind == PassFirst);
  assign later_pass = (cfg.kind == PassLater);

  // ---------------------------------------------------------------------------
  // Later-pass head
  // ---------------------------------------------------------------------------
  head_state_e            head_state_q;
  logic        [DimW-1:0] head_col_q;
  logic        [DimW-1:0] head_row_q;
  logic        [     3:0] head_round_q;
  logic                   head_last_col;
  logic                   head_last_row;
  logic                   head_last_round;
  logic                   admit;
  logic                   send_pad;

  assign head_last_row   = (head_row_q == cfg.height - DimW'(1));
  assign head_last_round = (head_round_q == cfg.active_stages - 4'd1);
  logic flow_needed;
  logic credit_go;

  // A beat that pushes a flow word out of the last stage needs a credit
  assign credit_go = !flow_needed || flow_credit_ok;
  assign admit     = (head_state_q == HeadPixels) && flow_q.valid && rec_q.valid && credit_go;
  assign send_pad  = (head_state_q == HeadPads) && credit_go;

  // A pad round is W+1 beats long, so the column runs to W there
  always_comb begin
    if (head_state_q == HeadPads) begin
      head_last_col = (head_col_q == cfg.width);
    end else begin
      head_last_col = (head_col_q == cfg.width - DimW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_flush) begin
      head_state_q <= HeadIdle;
      head_col_q   <= '0;
      head_row_q   <= '0;
      head_round_q <= '0;
    end else if (pass_start) begin
      head_state_q <= later_pass ? HeadPixels : HeadIdle;
      head_col_q   <= '0;
      head_row_q   <= '0;
      head_round_q <= '0;
    end else if (admit || send_pad) begin
      head_col_q <= head_last_col ? '0 : head_col_q + DimW'(1);
      if (admit && head_last_col) begin
        head_row_q <= head_row_q + DimW'(1);
        if (head_last_row) begin
          head_state_q <= HeadPads;
        end
      end
      if (send_pad && head_last_col) begin
        head_round_q <= head_round_q + 4'd1;
        if (head_last_round) begin
          head_state_q <= HeadIdle;
        end
      end
    end
  end

  assign flow_q.ready     = admit;
  assign rec_q.ready      = admit;
  assign flow_credit_take = (admit || send_pad) && flow_needed;

  sgof_beat_window u_flow_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (pass_flush),
      .start_i     (pass_start),
      .enable_i    (later_pass),
      .lead_units_i(cfg.active_stages),
      .width_i     (cfg.width),
      .height_i    (cfg.height),
      .beat_i      (admit || send_pad),
      .in_window_o (flow_needed)
  );

  // ---------------------------------------------------------------------------
  // Stage chain
  // ---------------------------------------------------------------------------
  // Each stage input leaves from a flop here and enters a flop in the stage,
  // so a link between two stages costs two cycles. The head beat of a later
  // pass is made straight into the register of stage 0.
  logic  [NUM_STAGES-1:0] active;
  logic                   chain_valid    [NUM_STAGES];
  logic                   chain_load     [NUM_STAGES];
  beat_t                  chain_beat     [NUM_STAGES];
  logic                   chain_valid_q  [NUM_STAGES];
  beat_t                  chain_beat_q   [NUM_STAGES];
  logic  [     IterW-1:0] iteration_q    [NUM_STAGES];
  logic                   stage_out_valid[NUM_STAGES];
  beat_t                  stage_out_beat [NUM_STAGES];
  beat_t                  head_beat;

  always_comb begin
    head_beat      = '0;
    head_beat.pad  = send_pad;
    head_beat.flow = flow_word_t'(flow_q.data[FlowWordW-1:0]);
    head_beat.rec  = record_t'(rec_q.data[RecordW-1:0]);
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    assign active[stage] = (first_pass || later_pass) && (cfg.active_stages > 4'(stage));

    if (stage == 0) begin : g_head
      assign chain_valid[stage] = active[stage] && (first_pass ? in.valid : (admit || send_pad));
      assign chain_load[stage]  = active[stage] && (first_pass ? in.valid : admit);
      assign chain_beat[stage]  = first_pass ? in.beat : head_beat;
    end else begin : g_chain
      assign chain_valid[stage] = active[stage] && stage_out_valid[stage-1];
      assign chain_load[stage]  = chain_valid[stage];
      assign chain_beat[stage]  = stage_out_beat[stage-1];
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_flush) begin
        chain_valid_q[stage] <= 1'b0;
      end else begin
        chain_valid_q[stage] <= chain_valid[stage];
      end
    end

    // Head pads keep the flow word and record of the beat before
    always_ff @(posedge clk_i) begin
      if (chain_valid[stage]) begin
        chain_beat_q[stage].pad <= chain_beat[stage].pad;
      end
      if (chain_load[stage]) begin
        chain_beat_q[stage].flow <= chain_beat[stage].flow;
        chain_beat_q[stage].rec  <= chain_beat[stage].rec;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        iteration_q[stage] <= '0;
      end else begin
        iteration_q[stage] <= cfg.iter_base + IterW'(stage + 1);
      end
    end

    assign stage_in_valid_o[stage] = chain_valid_q[stage];
    assign stage_in_beat_o[stage]  = chain_beat_q[stage];
    assign iteration_o[stage]      = iteration_q[stage];
    assign stage_out_valid[stage]  = stage_out_valid_i[stage];
    assign stage_out_beat[stage]   = stage_out_beat_i[stage];

  end

  // ---------------------------------------------------------------------------
  // Output select
  // ---------------------------------------------------------------------------
  // The last active stage is decoded into a flop per stage, so a stage output
  // passes one AND-OR level before the output register.
  logic [NUM_STAGES-1:0] last_q;
  logic                  sel_valid;
  logic [ FlowWordW-1:0] sel_flow;
  logic                  out_valid_q;
  logic [     ElemW-1:0] out_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        last_q[stage] <= (first_pass || later_pass) && (cfg.active_stages == 4'(stage + 1));
      end
    end
  end

  always_comb begin
    sel_valid = 1'b0;
    sel_flow  = '0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      sel_valid = sel_valid || (last_q[stage] && stage_out_valid[stage] && !stage_out_beat[stage].pad);
      sel_flow  = sel_flow | (last_q[stage] ? stage_out_beat[stage].flow : FlowWordW'(0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_flush) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= sel_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid) begin
      out_data_q <= ElemW'(sel_flow);
    end
  end

  assign flow_out.valid = out_valid_q;
  assign flow_out.data  = out_data_q;

endmodule
