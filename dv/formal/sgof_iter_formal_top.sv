// =============================================================================
// sgof_iter_formal_top.sv : sgof_iter proof harness and input contract
// =============================================================================

module sgof_iter_formal_top
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH    = 16,
    parameter int unsigned NUM_STAGES   = 2,
    parameter int unsigned FRAME_WIDTH  = 16,
    parameter int unsigned FRAME_HEIGHT = 4,
    parameter int unsigned DRAIN        = 96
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
    input logic credit_ret_i
);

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
  pass_cfg_t        cfg_q;
  logic             busy_q;
  logic      [11:0] beats_q;
  logic      [11:0] flows_q;
  logic      [11:0] records_q;
  logic      [ 7:0] quiet_q;
  logic      [11:0] pixels;
  logic      [11:0] total_beats;
  logic             first_busy;
  logic             later_busy;
  logic             flow_take;
  logic             rec_take;
  logic             sent_all;
  logic             drained;

  assign pixels      = 12'(FRAME_WIDTH * FRAME_HEIGHT);
  assign total_beats = pixels + 12'(cfg_q.active_stages) * 12'(FRAME_WIDTH + 1);
  assign first_busy  = busy_q && (cfg_q.kind == PassFirst);
  assign later_busy  = busy_q && (cfg_q.kind == PassLater);
  assign flow_take   = flow_valid_i && flow_in.ready;
  assign rec_take    = rec_valid_i && rec_in.ready;
  assign sent_all    = first_busy ? (beats_q == total_beats) : (flows_q == pixels) && (records_q == pixels);
  assign drained     = sent_all && (quiet_q == 8'(DRAIN));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cfg_q <= cfg;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q <= 1'b0;
    end else if (start_i) begin
      busy_q <= (cfg.kind == PassFirst) || (cfg.kind == PassLater);
    end else if (drained) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      beats_q   <= '0;
      flows_q   <= '0;
      records_q <= '0;
      quiet_q   <= '0;
    end else begin
      beats_q   <= beats_q + 12'(beat_valid_i && first_busy);
      flows_q   <= flows_q + 12'(flow_take && later_busy);
      records_q <= records_q + 12'(rec_take && later_busy);

      // Later-pass pads wait for credit, so only cycles with credit count
      if (sent_all && !drained && (first_busy || credit_ok_i)) begin
        quiet_q <= quiet_q + 8'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass start and configuration
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!start_i || !busy_q);
      assume (!start_i || !flush_i);
      assume (start_i || (cfg == cfg_q));
      assume ((cfg.active_stages >= 4'd1) && (32'(cfg.active_stages) <= NUM_STAGES));
    end else begin
      assume (!start_i);
    end
  end

  // ---------------------------------------------------------------------------
  // First-pass beats from the gradient unit
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (cfg.kind == PassFirst) begin
      assume (!beat_valid_i || (first_busy && !start_i && (beats_q < total_beats)));
      assume (!beat_valid_i || (beat_i.pad == (beats_q >= pixels)));
    end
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
    if (cfg.kind == PassLater) begin
      assume (!flow_valid_i || (later_busy && !start_i && (flows_q < pixels)));
      assume (!rec_valid_i || (later_busy && !start_i && (records_q < pixels)));
    end
    if (!start_i && !flush_i) begin
      assume (!flow_hold_q || (flow_valid_i && (flow_data_i == flow_data_q)));
      assume (!rec_hold_q || (rec_valid_i && (rec_data_i == rec_data_q)));
    end
  end

endmodule
