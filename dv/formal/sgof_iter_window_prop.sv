// =============================================================================
// sgof_iter_window_prop.sv : formal check of each stage's neighbour window
// =============================================================================

// The harness picks one watched pixel per pass and tags its flow word (bit 0
// of u set, bit 0 of v clear, every other word the reverse) at the input of
// the stage array and out of every stage. Every window of a stage whose
// clamped 3x3 neighbourhood holds that pixel must show its tags there. The
// pick is free, so a window that shows a wrong, stale or swapped word fails
// for some pick.
module sgof_iter_window_prop
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 16,
    parameter int unsigned MAX_HEIGHT = 3,
    parameter int unsigned NUM_STAGES = DefaultNumStages
) (
    input logic      clk_i,
    input logic      rst_ni,
    input pass_cfg_t cfg,
    input logic      pass_start,
    input logic      in_valid,
    input beat_t     in_beat,
    input logic      flow_in_valid,
    input logic      flow_in_ready,
    input logic      stage_out_valid[NUM_STAGES],
    input beat_t     stage_out_beat [NUM_STAGES]
);

  localparam int unsigned CountW = $clog2((MAX_WIDTH + 1) * (MAX_HEIGHT + NUM_STAGES) + 1);
  localparam int unsigned ColW = $clog2(MAX_WIDTH + 1);
  localparam int unsigned RowW = $clog2(MAX_HEIGHT + 1);

  logic              first_pass;
  logic              later_pass;
  logic              open;
  logic [CountW-1:0] pixels;
  logic [CountW-1:0] watch;
  logic [  ColW-1:0] last_col;
  logic [  RowW-1:0] last_row;

  assign first_pass = (cfg.kind == PassFirst);
  assign later_pass = (cfg.kind == PassLater);
  assign open       = sgof_iter_formal_top.steady;
  assign pixels     = sgof_iter_formal_top.pixels;
  assign watch      = sgof_iter_formal_top.watch_q;
  assign last_col   = ColW'(cfg.width - DimW'(1));
  assign last_row   = RowW'(cfg.height - DimW'(1));

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    // -------------------------------------------------------------------------
    // Upstream flow words
    // -------------------------------------------------------------------------
    logic              made;
    logic [CountW-1:0] made_q;
    logic [CountW-1:0] made_expected;

    if (stage == 0) begin : g_head
      assign made = first_pass ? (in_valid && !in_beat.pad) : (later_pass && flow_in_valid && flow_in_ready);
      assign made_expected = later_pass ? sgof_iter_formal_top.flows_q
          : (sgof_iter_formal_top.head_beats_q < pixels) ? sgof_iter_formal_top.head_beats_q : pixels;
    end else begin : g_chain
      assign made          = stage_out_valid[stage-1] && !stage_out_beat[stage-1].pad;
      assign made_expected = sgof_iter_formal_top.stage_out_real[stage-1];
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start) begin
        made_q <= '0;
      end else begin
        made_q <= made_q + CountW'(made);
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

    logic [ColW-1:0] center_x_q;
    logic [RowW-1:0] center_y_q;
    logic [ColW-1:0] column     [3];
    logic [RowW-1:0] row        [3];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || pass_start) begin
        center_x_q <= '0;
        center_y_q <= '0;
      end else if (live) begin
        center_x_q <= (center_x_q == last_col) ? '0 : center_x_q + ColW'(1);
        center_y_q <= (center_x_q == last_col) ? center_y_q + RowW'(1) : center_y_q;
      end
    end

    // Clamped neighbour coordinates
    assign column[0] = (center_x_q == '0) ? center_x_q : center_x_q - ColW'(1);
    assign column[1] = center_x_q;
    assign column[2] = (center_x_q == last_col) ? center_x_q : center_x_q + ColW'(1);
    assign row[0]    = (center_y_q == '0) ? center_y_q : center_y_q - RowW'(1);
    assign row[1]    = center_y_q;
    assign row[2]    = (center_y_q == last_row) ? center_y_q : center_y_q + RowW'(1);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (!live || (open && (DimW'(center_y_q) < cfg.height)));

        // Helpers: both counters match the pipeline state
        assert (!open || (made_q == made_expected));
        assert (!open || (CountW'(center_y_q) * CountW'(cfg.width) + CountW'(center_x_q)
                          == sgof_iter_formal_top.stage_windows[stage]));
        assert (!open || (center_x_q <= last_col));
      end
    end

    for (genvar north_south = 0; north_south < 3; north_south++) begin : g_row
      for (genvar west_east = 0; west_east < 3; west_east++) begin : g_col

        logic [CountW-1:0] source;
        logic              watched;

        assign source  = CountW'(row[north_south]) * CountW'(cfg.width) + CountW'(column[west_east]);
        assign watched = live && (source == watch);

        always_ff @(posedge clk_i) begin
          if (rst_ni) begin
            assert (!watched || (made_q > watch));
            assert (!watched || window_u[north_south][west_east][0]);
            assert (!watched || !window_v[north_south][west_east][0]);
          end
        end

      end
    end

  end

endmodule

bind sgof_iter sgof_iter_window_prop #(
    .MAX_WIDTH (MAX_WIDTH),
    .NUM_STAGES(NUM_STAGES)
) u_sgof_iter_window_prop (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (u_head.cfg),
    .pass_start     (u_head.pass_start),
    .in_valid       (in.valid),
    .in_beat        (in.beat),
    .flow_in_valid  (flow_in.valid),
    .flow_in_ready  (flow_in.ready),
    .stage_out_valid(stage_out_valid),
    .stage_out_beat (stage_out_beat)
);
