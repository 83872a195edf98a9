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
    input logic      rec_ram_en
);

  // Cycles from an input beat to the output beat it produces
  localparam int unsigned Latency = 19;

  logic [31:0] in_count_q;
  logic [31:0] out_count_q;
  logic [31:0] pixels;
  logic [31:0] lead;
  logic [ 5:0] settled_q;
  logic        settled;

  assign pixels  = 32'(cfg.width) * 32'(cfg.height);
  assign lead    = 32'(cfg.width) + 32'd1;
  assign settled = (settled_q >= 6'(Latency));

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
  a_rows_ram_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rows_ram_en |-> in_valid);

  a_rec_ram_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_ram_en |-> in_valid);

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_flush |=> !out_valid);

endmodule

bind sgof_iter_stage sgof_iter_stage_chk u_sgof_iter_stage_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg        (cfg),
    .pass_start (pass.start),
    .pass_flush (pass.flush),
    .in_valid   (in.valid),
    .in_beat    (in.beat),
    .out_valid  (out.valid),
    .out_beat   (out.beat),
    .rows_ram_en(rows_ram_en),
    .rec_ram_en (rec_ram_en)
);
