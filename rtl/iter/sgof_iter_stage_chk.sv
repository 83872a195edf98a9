// =============================================================================
// sgof_iter_stage_chk.sv : Jacobi stage beat and RAM assertions
// =============================================================================

module sgof_iter_stage_chk
  import sgof_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input pass_cfg_t cfg,
    input logic      pass_start,
    input logic      pass_flush,
    input logic      in_valid,
    input beat_t     in_beat,
    input logic      out_valid,
    input beat_t     out_beat,
    input logic      rows_ram_en,
    input logic      rec_ram_en,
    input logic      avg_operand_en,
    input logic      avg_product_en,
    input logic      grad_operand_en,
    input logic      grad_product_en,
    input logic      numer_operand_en,
    input logic      numer_product_en,
    input logic      rate_operand_en,
    input logic      rate_product_en
);

  // Cycles from an input beat at the port to the output beat it produces
  localparam int unsigned Latency = 20;

  // Cycles from an input beat at the port to the enables of its centre pixel
  localparam int unsigned AvgOperandDelay = 5;
  localparam int unsigned AvgProductDelay = 6;
  localparam int unsigned GradOperandDelay = 8;
  localparam int unsigned GradProductDelay = 9;
  localparam int unsigned NumerOperandDelay = 11;
  localparam int unsigned NumerProductDelay = 12;
  localparam int unsigned RateOperandDelay = 15;
  localparam int unsigned RateProductDelay = 16;

  logic [31:0] in_count_q;
  logic [31:0] out_count_q;
  logic [31:0] pixels;
  logic [31:0] lead;
  logic [ 5:0] settled_q;
  logic        settled;
  logic [ 4:0] reset_age_q;
  logic        level_pass;
  logic        real_in;

  assign pixels     = 32'(cfg.width) * 32'(cfg.height);
  assign lead       = 32'(cfg.width) + 32'd1;
  assign settled    = (settled_q >= 6'(Latency));
  assign level_pass = (cfg.kind == PassFirst) || (cfg.kind == PassLater);

  // An input beat whose centre is a pixel of the frame
  assign real_in    = in_valid && (in_count_q >= lead) && (in_count_q < lead + pixels);

  // ---------------------------------------------------------------------------
  // Beat counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start || pass_flush) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      in_count_q  <= in_count_q + 32'(in_valid);
      out_count_q <= out_count_q + 32'(out_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_flush) begin
      settled_q <= '0;
    end else if (!settled) begin
      settled_q <= settled_q + 6'd1;
    end
  end

  // Cycles since reset, up to the longest look-back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q < 5'(RateProductDelay)) begin
      reset_age_q <= reset_age_q + 5'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat order
  // ---------------------------------------------------------------------------
  a_in_pad_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid |-> (in_beat.pad == (in_count_q >= pixels)));

  a_out_pad_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> (out_beat.pad == (out_count_q >= pixels)));

  a_out_behind_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> (out_count_q + lead < in_count_q + 32'(in_valid)));

  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled) out_valid == $past(
      in_valid && (in_count_q >= lead), Latency
  ));

  // ---------------------------------------------------------------------------
  // RAM enables and flush
  // ---------------------------------------------------------------------------
  // The RAMs see a beat in the cycle after it reaches the port. A reset
  // drops every beat in flight, so no enable may rise within a look-back's
  // reach of one.
  a_rows_ram_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rows_ram_en |-> $past(rst_ni && in_valid));

  a_rec_ram_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_ram_en |-> $past(rst_ni && in_valid));

  // ---------------------------------------------------------------------------
  // Multiplier operand and product enables
  // ---------------------------------------------------------------------------
  // Each enable may rise only for the centre pixel of a beat taken its delay
  // earlier, so the operands hold while no pixel is valid.
  a_avg_operand_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      avg_operand_en |-> reset_age_q >= 5'(AvgOperandDelay) && $past(
      real_in, AvgOperandDelay
  ));

  a_avg_product_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      avg_product_en |-> reset_age_q >= 5'(AvgProductDelay) && $past(
      real_in, AvgProductDelay
  ));

  a_grad_operand_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grad_operand_en |-> reset_age_q >= 5'(GradOperandDelay) && $past(
      real_in, GradOperandDelay
  ));

  a_grad_product_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grad_product_en |-> reset_age_q >= 5'(GradProductDelay) && $past(
      real_in, GradProductDelay
  ));

  a_numer_operand_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      numer_operand_en |-> reset_age_q >= 5'(NumerOperandDelay) && $past(
      real_in, NumerOperandDelay
  ));

  a_numer_product_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      numer_product_en |-> reset_age_q >= 5'(NumerProductDelay) && $past(
      real_in, NumerProductDelay
  ));

  a_rate_operand_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_operand_en |-> reset_age_q >= 5'(RateOperandDelay) && $past(
      real_in, RateOperandDelay
  ));

  a_rate_product_en_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_product_en |-> reset_age_q >= 5'(RateProductDelay) && $past(
      real_in, RateProductDelay
  ));

  // ---------------------------------------------------------------------------
  // Enables outside a level pass
  // ---------------------------------------------------------------------------
  a_rows_ram_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !rows_ram_en);

  a_rec_ram_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !rec_ram_en);

  a_avg_operand_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !avg_operand_en);

  a_avg_product_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !avg_product_en);

  a_grad_operand_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !grad_operand_en);

  a_grad_product_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !grad_product_en);

  a_numer_operand_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !numer_operand_en);

  a_numer_product_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !numer_product_en);

  a_rate_operand_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !rate_operand_en);

  a_rate_product_en_no_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_pass |-> !rate_product_en);

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_flush |=> !out_valid);

endmodule

bind sgof_iter_stage sgof_iter_stage_chk u_sgof_iter_stage_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg             (cfg),
    .pass_start      (pass_q.start),
    .pass_flush      (pass_q.flush),
    .in_valid        (in.valid),
    .in_beat         (in.beat),
    .out_valid       (out.valid),
    .out_beat        (out.beat),
    .rows_ram_en     (rows_ram_en),
    .rec_ram_en      (rec_ram_en),
    .avg_operand_en  (live_q[StepQuad]),
    .avg_product_en  (live_q[StepAcc]),
    .grad_operand_en (live_q[StepAvg]),
    .grad_product_en (live_q[StepBar]),
    .numer_operand_en(live_q[StepPair]),
    .numer_product_en(live_q[StepNumer]),
    .rate_operand_en (live_q[StepShift]),
    .rate_product_en (live_q[StepRate])
);
