// =============================================================================
// sgof_iter_window_sva.sv : simulation assertions of each stage's window
// =============================================================================

// Keeps every flow word the upstream unit produces in the pass, so each window
// of a stage is compared with the clamped 3x3 neighbourhood of its centre.
module sgof_iter_window_sva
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
    input logic                  flow_in_valid,
    input logic                  flow_in_ready,
    input logic      [ElemW-1:0] flow_in_data,
    input logic                  stage_out_valid[NUM_STAGES],
    input beat_t                 stage_out_beat [NUM_STAGES]
);

  localparam int unsigned MaxPixels = MAX_WIDTH * 64;
  localparam int unsigned IndexW = $clog2(MaxPixels) + 1;

  logic            first_pass;
  logic            later_pass;
  logic [DimW-1:0] last_col;
  logic [DimW-1:0] last_row;
  logic            open_q;

  assign first_pass = (cfg.kind == PassFirst);
  assign later_pass = (cfg.kind == PassLater);
  assign last_col   = cfg.width - DimW'(1);
  assign last_row   = cfg.height - DimW'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_flush) begin
      open_q <= 1'b0;
    end else if (pass_start) begin
      open_q <= first_pass || later_pass;
    end
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    // -------------------------------------------------------------------------
    // Upstream flow words
    // -------------------------------------------------------------------------
    logic       made;
    flow_word_t made_flow;

    if (stage == 0) begin : g_head
      assign made = first_pass ? (in_valid && !in_beat.pad) : (later_pass && flow_in_valid && flow_in_ready);
      assign made_flow = first_pass ? in_beat.flow : flow_word_t'(flow_in_data[FlowWordW-1:0]);
    end else begin : g_chain
      assign made      = stage_out_valid[stage-1] && !stage_out_beat[stage-1].pad;
      assign made_flow = stage_out_beat[stage-1].flow;
    end

    logic       [31:0] made_q;
    flow_word_t        made_flow_q[MaxPixels];

    // An element taken in the registered start cycle is the first of the pass
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        made_q <= '0;
      end else if (pass_start) begin
        if (made) begin
          made_flow_q[0] <= made_flow;
        end
        made_q <= 32'(made);
      end else if (made) begin
        if (made_q < MaxPixels) begin
          made_flow_q[IndexW'(made_q)] <= made_flow;
        end
        made_q <= made_q + 32'd1;
      end
    end

    // -------------------------------------------------------------------------
    // Window of the stage
    // -------------------------------------------------------------------------
    // Rows are north, centre and south, columns west, centre and east.
    logic  live;
    flow_t window_u[3][3];
    flow_t window_v[3][3];

    assign live           = sgof_iter.g_stage[stage].u_stage.live_q[0];
    assign window_u[0][0] = sgof_iter.g_stage[stage].u_stage.g_comp[0].north_west;
    assign window_u[0][1] = sgof_iter.g_stage[stage].u_stage.g_comp[0].north;
    assign window_u[0][2] = sgof_iter.g_stage[stage].u_stage.g_comp[0].north_east;
    assign window_u[1][0] = sgof_iter.g_stage[stage].u_stage.g_comp[0].west;
    assign window_u[1][1] = sgof_iter.g_stage[stage].u_stage.g_comp[0].center;
    assign window_u[1][2] = sgof_iter.g_stage[stage].u_stage.g_comp[0].east;
    assign window_u[2][0] = sgof_iter.g_stage[stage].u_stage.g_comp[0].south_west;
    assign window_u[2][1] = sgof_iter.g_stage[stage].u_stage.g_comp[0].south;
    assign window_u[2][2] = sgof_iter.g_stage[stage].u_stage.g_comp[0].south_east;
    assign window_v[0][0] = sgof_iter.g_stage[stage].u_stage.g_comp[1].north_west;
    assign window_v[0][1] = sgof_iter.g_stage[stage].u_stage.g_comp[1].north;
    assign window_v[0][2] = sgof_iter.g_stage[stage].u_stage.g_comp[1].north_east;
    assign window_v[1][0] = sgof_iter.g_stage[stage].u_stage.g_comp[1].west;
    assign window_v[1][1] = sgof_iter.g_stage[stage].u_stage.g_comp[1].center;
    assign window_v[1][2] = sgof_iter.g_stage[stage].u_stage.g_comp[1].east;
    assign window_v[2][0] = sgof_iter.g_stage[stage].u_stage.g_comp[1].south_west;
    assign window_v[2][1] = sgof_iter.g_stage[stage].u_stage.g_comp[1].south;
    assign window_v[2][2] = sgof_iter.g_stage[stage].u_stage.g_comp[1].south_east;

    logic [DimW-1:0] center_x_q;
    logic [DimW-1:0] center_y_q;
    logic [DimW-1:0] column     [3];
    logic [DimW-1:0] row        [3];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start) begin
        center_x_q <= '0;
        center_y_q <= '0;
      end else if (live) begin
        center_x_q <= (center_x_q == last_col) ? '0 : center_x_q + DimW'(1);
        center_y_q <= (center_x_q == last_col) ? center_y_q + DimW'(1) : center_y_q;
      end
    end

    // Clamped neighbour coordinates
    assign column[0] = (center_x_q == '0) ? center_x_q : center_x_q - DimW'(1);
    assign column[1] = center_x_q;
    assign column[2] = (center_x_q == last_col) ? center_x_q : center_x_q + DimW'(1);
    assign row[0]    = (center_y_q == '0) ? center_y_q : center_y_q - DimW'(1);
    assign row[1]    = center_y_q;
    assign row[2]    = (center_y_q == last_row) ? center_y_q : center_y_q + DimW'(1);

    a_window_in_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live |-> open_q && (center_y_q < cfg.height));

    for (genvar north_south = 0; north_south < 3; north_south++) begin : g_row
      for (genvar west_east = 0; west_east < 3; west_east++) begin : g_col

        logic [31:0] source;

        assign source = 32'(row[north_south]) * 32'(cfg.width) + 32'(column[west_east]);

        a_window_made :
        assert property (@(posedge clk_i) disable iff (!rst_ni) live |-> (source < made_q));

        a_window_word :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            live |-> (window_u[north_south][west_east] == made_flow_q[IndexW'(source)].u)
            && (window_v[north_south][west_east] == made_flow_q[IndexW'(source)].v));

      end
    end

  end

endmodule

bind sgof_iter sgof_iter_window_sva #(
    .MAX_WIDTH (MAX_WIDTH),
    .NUM_STAGES(NUM_STAGES)
) u_sgof_iter_window_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (u_head.cfg),
    .pass_start     (u_head.pass_start),
    .pass_flush     (u_head.pass_flush),
    .in_valid       (in.valid),
    .in_beat        (in.beat),
    .flow_in_valid  (flow_in.valid),
    .flow_in_ready  (flow_in.ready),
    .flow_in_data   (flow_in.data),
    .stage_out_valid(stage_out_valid),
    .stage_out_beat (stage_out_beat)
);
