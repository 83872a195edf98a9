// =============================================================================
// sgof_iter_formal_top.sv : sgof_iter proof harness and input contract
// =============================================================================

module sgof_iter_formal_top
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH     = 16,
    parameter int unsigned NUM_STAGES    = 2,
    parameter int unsigned FRAME_WIDTH   = 16,
    parameter int unsigned FRAME_HEIGHT  = 3,
    parameter int unsigned STAGE_LATENCY = 20,
    parameter bit          RECORD_TAGS   = 1'b1,
    parameter bit          FLOW_TAGS     = 1'b1
) (
    input logic clk_i,

    input logic      start_i,
    input logic      flush_i,
    input pass_cfg_t cfg_i,

    input logic  beat_valid_i,
    input beat_t beat_i,

    input logic             flow_valid_i,
    input logic [ElemW-1:0] flow_data_i,
    input logic             flow_eol_i,
    input logic             flow_eof_i,
    input logic             rec_valid_i,
    input logic [ElemW-1:0] rec_data_i,
    input logic             rec_eol_i,
    input logic             rec_eof_i,

    input logic credit_ok_i,
    input logic credit_ret_i,

    input logic [$clog2((FRAME_WIDTH + 1) * (FRAME_HEIGHT + NUM_STAGES) + 1)-1:0] watch_pick_i
);

  localparam int unsigned CountW = $clog2((FRAME_WIDTH + 1) * (FRAME_HEIGHT + NUM_STAGES) + 1);
  localparam int unsigned StepCount = 17;  // record steps of sgof_iter_stage
  localparam int unsigned LinkLatency = STAGE_LATENCY + 1;  // a stage and the chain register before it
  localparam int unsigned QuietW = $clog2((FRAME_WIDTH + LinkLatency + 1) * NUM_STAGES + 3);

  // The bound checkers size their counters for at most three rows
  if (FRAME_HEIGHT > 3 || FRAME_WIDTH > MAX_WIDTH) begin : g_frame_check
    $error("frame larger than the checker counters");
  end

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  pass_cfg_t cfg;

  // Frame size held constant
  always_comb begin
    cfg        = cfg_i;
    cfg.width  = DimW'(FRAME_WIDTH);
    cfg.height = DimW'(FRAME_HEIGHT);
  end

  sgof_pass_if pass ();
  sgof_beat_if beat_in ();
  sgof_stream_if flow_in ();
  sgof_stream_if rec_in ();
  sgof_wr_if flow_out ();
  logic credit_take;

  assign pass.start          = start_i;
  assign pass.flush          = flush_i;
  assign pass.cfg            = cfg;
  assign beat_in.valid       = beat_valid_i;
  assign beat_in.beat        = beat_i;
  assign flow_in.valid       = flow_valid_i;
  assign flow_in.data        = flow_data_i;
  assign flow_in.eol         = flow_eol_i;
  assign flow_in.eof         = flow_eof_i;
  assign rec_in.valid        = rec_valid_i;
  assign rec_in.data         = rec_data_i;
  assign rec_in.eol          = rec_eol_i;
  assign rec_in.eof          = rec_eof_i;
  assign flow_out.ready      = 1'b1;
  assign flow_out.credit_ret = credit_ret_i;

  sgof_iter #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pass              (pass),
      .in                (beat_in),
      .flow_in           (flow_in),
      .rec_in            (rec_in),
      .flow_out          (flow_out),
      .flow_credit_ok_i  (credit_ok_i),
      .flow_credit_take_o(credit_take)
  );

  // ---------------------------------------------------------------------------
  // Pass bookkeeping
  // ---------------------------------------------------------------------------
  // The unit takes its pass control through registers, so the bookkeeping runs
  // on the registered start and flush. A pass is open from its start until a
  // flush or the next start. Its inputs are complete once stage 0 has taken
  // all W*H + active * (W+1) beats at its port, and it has drained
  // active * LinkLatency cycles later, when W0 has its last word.
  logic start_q;
  logic flush_q;
  logic started_q;

  always_ff @(posedge clk_i) begin
    start_q <= rst_ni && start_i;
    flush_q <= rst_ni && flush_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  pass_cfg_t              cfg_port_q;
  pass_cfg_t              cfg_q;
  logic                   open_q;
  logic                   busy;
  logic      [CountW-1:0] head_beats_q;
  logic      [CountW-1:0] chain_in_q;
  logic      [CountW-1:0] flows_q;
  logic      [CountW-1:0] records_q;
  logic      [QuietW-1:0] quiet_q;
  logic      [QuietW-1:0] drain;
  logic      [CountW-1:0] pixels;
  logic      [CountW-1:0] total_beats;
  logic                   first_busy;
  logic                   later_busy;
  logic                   flow_take;
  logic                   rec_take;
  logic                   complete;
  logic                   drained;

  assign pixels      = CountW'(FRAME_WIDTH * FRAME_HEIGHT);
  assign total_beats = pixels + CountW'(cfg_q.active_stages) * CountW'(FRAME_WIDTH + 1);
  assign complete    = (chain_in_q == total_beats);
  assign drain       = QuietW'(cfg_q.active_stages) * QuietW'(LinkLatency);
  assign drained     = complete && (quiet_q == drain);
  assign busy        = open_q && !drained;
  assign first_busy  = busy && (cfg_q.kind == PassFirst);
  assign later_busy  = busy && (cfg_q.kind == PassLater);
  assign flow_take   = flow_valid_i && flow_in.ready;
  assign rec_take    = rec_valid_i && rec_in.ready;

  // The configuration of the pass at the port, and the one that the
  // registered start brings in with the rest of the bookkeeping
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_port_q               <= '0;
      cfg_port_q.active_stages <= 4'd1;
      cfg_q                    <= '0;
      cfg_q.active_stages      <= 4'd1;
    end else begin
      if (start_i) begin
        cfg_port_q <= cfg;
      end
      if (start_q) begin
        cfg_q <= cfg_port_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_q) begin
      open_q <= 1'b0;
    end else if (start_q) begin
      open_q <= (cfg_port_q.kind == PassFirst) || (cfg_port_q.kind == PassLater);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_q) begin
      head_beats_q <= '0;
      chain_in_q   <= '0;
      flows_q      <= '0;
      records_q    <= '0;
      quiet_q      <= '0;
    end else begin
      head_beats_q <= head_beats_q + CountW'(dut.u_head.chain_valid[0]);
      chain_in_q   <= chain_in_q + CountW'(dut.stage_in_valid[0]);
      flows_q      <= flows_q + CountW'(flow_take && later_busy);
      records_q    <= records_q + CountW'(rec_take && later_busy);
      if (complete && !drained) begin
        quiet_q <= quiet_q + QuietW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass start and configuration
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!start_i || !busy);
      assume (!start_i || !flush_i);
      assume (!start_i || !start_q);
      assume (start_i || (cfg == cfg_port_q));
      assume ((cfg.active_stages >= 4'd1) && (32'(cfg.active_stages) <= NUM_STAGES));
    end else begin
      assume (!start_i);
    end
  end

  // ---------------------------------------------------------------------------
  // First-pass beats from the gradient unit
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    assume (!beat_valid_i || (first_busy && !start_q && (head_beats_q < total_beats)));
    assume (!beat_valid_i || (beat_i.pad == (head_beats_q >= pixels)));
  end

  // ---------------------------------------------------------------------------
  // Later-pass streams
  // ---------------------------------------------------------------------------
  logic             flow_hold_q;
  logic             rec_hold_q;
  logic [ElemW-1:0] flow_data_q;
  logic [ElemW-1:0] rec_data_q;

  always_ff @(posedge clk_i) begin
    flow_hold_q <= rst_ni && flow_valid_i && !flow_in.ready && !flush_i;
    rec_hold_q  <= rst_ni && rec_valid_i && !rec_in.ready && !flush_i;
    flow_data_q <= flow_data_i;
    rec_data_q  <= rec_data_i;
  end

  always_ff @(posedge clk_i) begin
    assume (!flow_valid_i || (later_busy && !start_q && (flows_q < pixels)));
    assume (!rec_valid_i || (later_busy && !start_q && (records_q < pixels)));
    if (!start_i && !flush_i) begin
      assume (!flow_hold_q || (flow_valid_i && (flow_data_i == flow_data_q)));
      assume (!rec_hold_q || (rec_valid_i && (rec_data_i == rec_data_q)));
    end
  end

  // ---------------------------------------------------------------------------
  // Watched pixel and tags
  // ---------------------------------------------------------------------------
  // The properties follow one pixel per pass, picked freely at the start. Its
  // record has bit 0 set, every other record of the pass bit 0 clear. Its flow
  // word has bit 0 of u set and bit 0 of v clear, every other word the
  // reverse, both at the input and out of stage 0, whose arithmetic is cut.
  logic [CountW-1:0] watch_q;
  logic [CountW-1:0] stage0_real_q;
  logic              first_pixel;
  logic              first_watched;
  logic              stage0_real;

  assign first_pixel   = beat_valid_i && !beat_i.pad && (cfg_q.kind == PassFirst);
  assign first_watched = (head_beats_q == watch_q);
  assign stage0_real   = dut.stage_out_valid[0] && !dut.stage_out_beat[0].pad;

  always_ff @(posedge clk_i) begin
    if (start_q) begin
      watch_q <= watch_pick_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_q) begin
      stage0_real_q <= '0;
    end else begin
      stage0_real_q <= stage0_real_q + CountW'(stage0_real);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && RECORD_TAGS) begin
      assume (!first_pixel || (beat_i.rec[0] == first_watched));
      assume (!(rec_valid_i && (cfg_q.kind == PassLater)) || (rec_data_i[0] == (records_q == watch_q)));
    end
    if (rst_ni && FLOW_TAGS) begin
      assume (!first_pixel || ((beat_i.flow.u[0] == first_watched) && (beat_i.flow.v[0] == !first_watched)));
      assume (!(flow_valid_i && (cfg_q.kind == PassLater))
              || ((flow_data_i[0] == (flows_q == watch_q)) && (flow_data_i[16] == (flows_q != watch_q))));
      assume (!stage0_real || ((dut.stage_out_beat[0].flow.u[0] == (stage0_real_q == watch_q))
                               && (dut.stage_out_beat[0].flow.v[0] == (stage0_real_q != watch_q))));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage invariants
  // ---------------------------------------------------------------------------
  // The checkers bound in sgof_iter see the registered cfg, which holds the
  // next pass in a registered start cycle, so their pass state is checked
  // outside those cycles
  logic steady;

  assign steady = open_q && !start_q;

  logic [CountW-1:0] stage_beats   [NUM_STAGES];
  logic [CountW-1:0] stage_out_all [NUM_STAGES];
  logic [CountW-1:0] stage_out_real[NUM_STAGES];
  logic [CountW-1:0] stage_windows [NUM_STAGES];
  logic              stage_empty   [NUM_STAGES];

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage

    logic [127:0] rows_mem    [MAX_WIDTH/2];
    logic [  1:0] rec_mem_tags[MAX_WIDTH/2];
    logic         rec_tags    [  StepCount];

    for (genvar address = 0; address < MAX_WIDTH / 2; address++) begin : g_address
      assign rows_mem[address] = dut.g_stage[stage].u_stage.u_rows.u_ram.g_flops.mem[address];
      assign rec_mem_tags[address] = {
        dut.g_stage[stage].u_stage.u_records.u_ram.g_flops.mem[address][RecordW],
        dut.g_stage[stage].u_stage.u_records.u_ram.g_flops.mem[address][0]
      };
    end

    for (genvar step = 0; step < StepCount; step++) begin : g_step
      assign rec_tags[step] = dut.g_stage[stage].u_stage.rec_q[step][0];
    end

    sgof_iter_stage_inv #(
        .MAX_WIDTH (MAX_WIDTH),
        .NUM_STAGES(NUM_STAGES),
        .CountW    (CountW),
        .RECORDS   (RECORD_TAGS),
        .FLOWS     (FLOW_TAGS),
        .Steps     (StepCount),
        .DrainBase (stage * LinkLatency + 1)
    ) u_inv (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clear(start_q || flush_q),
        .open(open_q),
        .complete(complete),
        .quiet(8'(quiet_q)),
        .width(CountW'(FRAME_WIDTH)),
        .pixels(pixels),
        .watch(watch_q),
        .in_valid(dut.g_stage[stage].u_stage.in_valid_q),
        .in_flow(dut.g_stage[stage].u_stage.in_flow_q),
        .in_rec_tag(dut.g_stage[stage].u_stage.in_rec_q[0]),
        .col_q(dut.g_stage[stage].u_stage.col_q),
        .row_q(dut.g_stage[stage].u_stage.row_q),
        .odd_beat_q(dut.g_stage[stage].u_stage.odd_beat_q),
        .valid_b(dut.g_stage[stage].u_stage.valid_b),
        .emit_b(dut.g_stage[stage].u_stage.emit_b),
        .real_b(dut.g_stage[stage].u_stage.real_b),
        .left_b(dut.g_stage[stage].u_stage.left_b),
        .right_b(dut.g_stage[stage].u_stage.right_b),
        .top_b(dut.g_stage[stage].u_stage.top_b),
        .bottom_b(dut.g_stage[stage].u_stage.bottom_b),
        .flow_b(dut.g_stage[stage].u_stage.flow_b),
        .live_q(dut.g_stage[stage].u_stage.live_q),
        .emit_q(dut.g_stage[stage].u_stage.emit_q),
        .out_pad(dut.g_stage[stage].u_stage.out_beat_q.pad),
        .rows_ptr_q(dut.g_stage[stage].u_stage.u_rows.ptr_q),
        .rows_odd_q(dut.g_stage[stage].u_stage.u_rows.odd_beat_q),
        .rows_pending_q(dut.g_stage[stage].u_stage.u_rows.read_pending_q),
        .rows_item_prev_q(dut.g_stage[stage].u_stage.u_rows.item_prev_q),
        .rows_word_q(dut.g_stage[stage].u_stage.u_rows.word_q),
        .rows_rdata(dut.g_stage[stage].u_stage.u_rows.rdata),
        .rows_prev_high_q(dut.g_stage[stage].u_stage.u_rows.prev_high_q),
        .rows_mem(rows_mem),
        .rec_ptr_q(dut.g_stage[stage].u_stage.u_records.ptr_q),
        .rec_odd_q(dut.g_stage[stage].u_stage.u_records.odd_beat_q),
        .rec_pending_q(dut.g_stage[stage].u_stage.u_records.read_pending_q),
        .rec_item_prev_tag(dut.g_stage[stage].u_stage.u_records.item_prev_q[0]),
        .rec_word_tags({
          dut.g_stage[stage].u_stage.u_records.word_q[RecordW], dut.g_stage[stage].u_stage.u_records.word_q[0]
        }),
        .rec_rdata_tags({
          dut.g_stage[stage].u_stage.u_records.rdata[RecordW], dut.g_stage[stage].u_stage.u_records.rdata[0]
        }),
        .rec_prev_high_tag(dut.g_stage[stage].u_stage.u_records.prev_high_q[0]),
        .rec_mem_tags(rec_mem_tags),
        .win_q(dut.g_stage[stage].u_stage.win_q),
        .rec_tags(rec_tags),
        .out_rec_tag(dut.g_stage[stage].u_stage.out_beat_q.rec[0]),
        .beats_out(stage_beats[stage]),
        .out_all(stage_out_all[stage]),
        .out_real(stage_out_real[stage]),
        .windows(stage_windows[stage]),
        .empty(stage_empty[stage])
    );

  end

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  // Every part of the unit registers the pass control, and all of them hold
  // the registered start, flush and configuration of the harness.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((dut.u_head.pass_start == start_q) && (dut.u_head.pass_flush == flush_q));
      assert (!started_q || (dut.u_head.cfg == cfg_port_q));
      assert (start_q || (cfg_q == cfg_port_q));
      assert (!open_q || started_q);
      assert (!start_q || !busy);
      assert (!(start_q && flush_q));
    end
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_pass_reg
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (dut.g_stage[stage].u_stage.clear == (start_q || flush_q));
        assert (dut.g_stage[stage].u_stage.pass_q.flush == flush_q);
        assert (!started_q || (dut.g_stage[stage].u_stage.cfg == cfg_port_q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chain invariants
  // ---------------------------------------------------------------------------
  // Stage s takes its last beat at its port s * LinkLatency - 1 cycles after
  // the inputs are complete, so every valid bit of the stage has cleared
  // (s + 1) * LinkLatency cycles after.
  logic [QuietW-1:0] quiet_at[NUM_STAGES+1];
  logic [NUM_STAGES-1:0] last_stage;

  always_comb begin
    for (int stage = 0; stage <= NUM_STAGES; stage++) begin
      quiet_at[stage] = QuietW'(stage * LinkLatency);
    end
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      last_stage[stage] = (cfg_q.active_stages == 4'(stage + 1));
    end
  end

  // Later-pass skid buffers, elements held
  logic [1:0] flow_held;
  logic [1:0] rec_held;
  logic       flow_skids_empty;

  assign flow_held = 2'(dut.u_head.u_flow_skid.u_skid.out_valid_q) + 2'(dut.u_head.u_flow_skid.u_skid.skid_valid_q);
  assign rec_held  = 2'(dut.u_head.u_rec_skid.u_skid.out_valid_q) + 2'(dut.u_head.u_rec_skid.u_skid.skid_valid_q);
  assign flow_skids_empty = (flow_held == '0) && (rec_held == '0);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!open_q || (cfg_q.kind == PassFirst) || (cfg_q.kind == PassLater));
      assert (!open_q || (stage_beats[0] + CountW'(dut.g_stage[0].u_stage.in_valid_q) == chain_in_q));
      assert (!open_q || (head_beats_q == chain_in_q + CountW'(dut.stage_in_valid[0])));
      assert (!open_q || (stage0_real_q == stage_out_real[0]));
      assert (!open_q || (chain_in_q <= total_beats));
      assert (!open_q || (head_beats_q <= total_beats));
      assert (!complete || !open_q || (quiet_q <= drain));
      assert (complete || !open_q || (quiet_q == '0));
      assert ((cfg_q.active_stages >= 4'd1) && (32'(cfg_q.active_stages) <= NUM_STAGES));
      assert (!steady || (dut.u_head.last_q == last_stage));
      assert (open_q || ((dut.u_head.head_state_q == 2'd0) && flow_skids_empty && !flow_out.valid));
      assert (!open_q || (cfg_q.kind != PassFirst) || ((dut.u_head.head_state_q == 2'd0) && flow_skids_empty));
      assert (!(open_q && complete && (cfg_q.kind == PassLater)) || (dut.u_head.head_state_q == 2'd0));
      assert (!(open_q && complete) || (quiet_q <= quiet_at[cfg_q.active_stages]) || !flow_out.valid);
    end
  end

  // Skid buffers: the ready is low while the skid entry is full, and the
  // skid entry is full only behind a full output register
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!(dut.u_head.u_flow_skid.u_skid.in_ready_q && dut.u_head.u_flow_skid.u_skid.skid_valid_q));
      assert (!(dut.u_head.u_rec_skid.u_skid.in_ready_q && dut.u_head.u_rec_skid.u_skid.skid_valid_q));
      assert (!dut.u_head.u_flow_skid.u_skid.skid_valid_q || dut.u_head.u_flow_skid.u_skid.out_valid_q);
      assert (!dut.u_head.u_rec_skid.u_skid.skid_valid_q || dut.u_head.u_rec_skid.u_skid.out_valid_q);
    end
  end

  // Later-pass head
  logic              later_open;
  logic [CountW-1:0] admitted;
  logic [CountW-1:0] head_position;

  assign later_open    = open_q && (cfg_q.kind == PassLater);
  assign admitted      = records_q - CountW'(rec_held);
  assign head_position = CountW'(32'(dut.u_head.head_row_q) * FRAME_WIDTH + 32'(dut.u_head.head_col_q));

  always_ff @(posedge clk_i) begin
    if (rst_ni && later_open) begin
      assert ((records_q <= pixels) && (flows_q <= pixels));
      assert (CountW'(rec_held) <= records_q);
      assert (CountW'(flow_held) <= flows_q);
      assert (flows_q - CountW'(flow_held) == admitted);
      assert (dut.u_head.head_state_q != 2'd3);
      if (dut.u_head.head_state_q == 2'd1) begin
        assert (dut.u_head.head_col_q < DimW'(FRAME_WIDTH));
        assert (dut.u_head.head_row_q < DimW'(FRAME_HEIGHT));
        assert (dut.u_head.head_round_q == '0);
        assert (head_position == admitted);
        assert (head_beats_q == admitted);
        assert (admitted < pixels);
      end
      if (dut.u_head.head_state_q == 2'd2) begin
        assert (dut.u_head.head_col_q <= DimW'(FRAME_WIDTH));
        assert (dut.u_head.head_round_q < cfg_q.active_stages);
        assert (records_q == pixels);
        assert (flow_skids_empty);
        assert (head_beats_q == pixels + CountW'(dut.u_head.head_round_q) * CountW'(FRAME_WIDTH + 1)
                + CountW'(dut.u_head.head_col_q));
      end
      if (dut.u_head.head_state_q == 2'd0) begin
        assert (head_beats_q == total_beats);
        assert (records_q == pixels);
        assert (flow_skids_empty);
      end
    end
  end

  // Elements held in the skid buffers, oldest in the output register
  if (RECORD_TAGS) begin : g_rec_skid_tags
    always_ff @(posedge clk_i) begin
      if (rst_ni && later_open) begin
        if (dut.u_head.u_rec_skid.u_skid.out_valid_q) begin
          assert (dut.u_head.u_rec_skid.u_skid.out_data_q[0] == (admitted == watch_q));
        end
        if (dut.u_head.u_rec_skid.u_skid.skid_valid_q) begin
          assert (dut.u_head.u_rec_skid.u_skid.skid_data_q[0] == (admitted + CountW'(1) == watch_q));
        end
      end
    end
  end

  if (FLOW_TAGS) begin : g_flow_skid_tags
    always_ff @(posedge clk_i) begin
      if (rst_ni && later_open) begin
        if (dut.u_head.u_flow_skid.u_skid.out_valid_q) begin
          assert (dut.u_head.u_flow_skid.u_skid.out_data_q[0] == (admitted == watch_q));
          assert (dut.u_head.u_flow_skid.u_skid.out_data_q[16] == (admitted != watch_q));
        end
        if (dut.u_head.u_flow_skid.u_skid.skid_valid_q) begin
          assert (dut.u_head.u_flow_skid.u_skid.skid_data_q[0] == (admitted + CountW'(1) == watch_q));
          assert (dut.u_head.u_flow_skid.u_skid.skid_data_q[16] == (admitted + CountW'(1) != watch_q));
        end
      end
    end
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_chain

    logic               active;
    logic               link_valid;
    beat_t              link_beat;
    logic  [CountW-1:0] link_index;
    logic               link_pixel;

    assign active     = (cfg_q.active_stages > 4'(stage));
    assign link_valid = dut.stage_in_valid[stage];
    assign link_beat  = dut.stage_in_beat[stage];
    assign link_index = stage_beats[stage] + CountW'(dut.g_stage[stage].u_stage.in_valid_q);
    assign link_pixel = link_valid && (link_index < pixels);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (open_q || (stage_empty[stage] && !link_valid));
        assert (!open_q || active || (stage_empty[stage] && !link_valid && (stage_beats[stage] == '0)));
        assert (!(open_q && complete && (quiet_q >= quiet_at[stage+1])) || stage_empty[stage]);
        assert (!(open_q && complete && (quiet_q >= quiet_at[stage])) || !link_valid);
      end
    end

    // The chain register holds the beat that the stage takes next
    if (RECORD_TAGS) begin : g_rec_tags
      always_ff @(posedge clk_i) begin
        if (rst_ni && open_q && link_pixel) begin
          assert (link_beat.rec[0] == (link_index == watch_q));
        end
      end
    end

    if (FLOW_TAGS) begin : g_flow_tags
      always_ff @(posedge clk_i) begin
        if (rst_ni && open_q && link_pixel) begin
          assert (link_beat.flow.u[0] == (link_index == watch_q));
          assert (link_beat.flow.v[0] == (link_index != watch_q));
        end
      end
    end

    if (stage > 0) begin : g_link
      always_ff @(posedge clk_i) begin
        if (rst_ni && open_q && active) begin
          assert (link_index + CountW'(link_valid) == stage_out_all[stage-1]);
        end
      end
    end

  end

endmodule
