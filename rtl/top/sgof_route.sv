// =============================================================================
// sgof_route.sv : channel routing by pass kind, write credits
// =============================================================================

module sgof_route
  import sgof_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,

    sgof_pass_if.unit pass,

    // DMA side
    sgof_stream_if.dst rd0,
    sgof_stream_if.dst rd1,
    sgof_wr_if.src     wr0,
    sgof_wr_if.src     wr1,
    sgof_wr_if.src     wr2,

    // Unit side
    sgof_stream_if.src pyr_in,
    sgof_stream_if.src grad_i1,
    sgof_stream_if.src warp_coarse,
    sgof_stream_if.src iter_flow_in,
    sgof_stream_if.src iter_rec_in,
    sgof_wr_if.dst     pyr_lvl1,
    sgof_wr_if.dst     pyr_lvl2,
    sgof_wr_if.dst     pyr_lvl3,
    sgof_wr_if.dst     grad_rec,
    sgof_wr_if.dst     iter_flow_out,

    // Datapath head credit
    input  logic grad_flow_take,
    input  logic grad_rec_take,
    input  logic iter_flow_take,
    output logic flow_credit_ok,
    output logic rec_credit_ok
);

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  // Every output leaves from a flop and every input is registered before it
  // steers anything. The selections of the next cycle come from the pass
  // kind at the port, which the pass register shows a cycle later.
  sgof_pass_if pass_q ();

  sgof_pass_reg u_pass_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .in    (pass),
      .out   (pass_q),
      .open_o()
  );

  logic sel_pyr;
  logic sel_first;
  logic sel_later;
  logic sel_level;
  logic next_pyr;
  logic next_first;
  logic next_later;
  logic next_level;

  assign sel_pyr    = (pass_q.cfg.kind == PassPyr);
  assign sel_first  = (pass_q.cfg.kind == PassFirst);
  assign sel_later  = (pass_q.cfg.kind == PassLater);
  assign sel_level  = sel_first || sel_later;
  assign next_pyr   = (pass.cfg.kind == PassPyr);
  assign next_first = (pass.cfg.kind == PassFirst);
  assign next_later = (pass.cfg.kind == PassLater);
  assign next_level = next_first || next_later;

  // The readies of the iteration unit meet their select in the read buffers,
  // so that select is taken from a flop and not from the kind decode.
  logic iter_sel_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      iter_sel_q <= 1'b0;
    end else begin
      iter_sel_q <= next_later;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel 0
  // ---------------------------------------------------------------------------
  logic [2:0] rd0_valid;

  sgof_stream_fan #(
      .Ways(3)
  ) u_rd0_fan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pass_q.flush),
      .sel_i      ({iter_sel_q, sel_first, sel_pyr}),
      .sel_next_i ({next_later, next_first, next_pyr}),
      .in_valid_i (rd0.valid),
      .in_ready_o (rd0.ready),
      .in_data_i  (rd0.data),
      .in_eol_i   (rd0.eol),
      .in_eof_i   (rd0.eof),
      .out_valid_o(rd0_valid),
      .out_ready_i({iter_flow_in.ready, grad_i1.ready, pyr_in.ready}),
      .out_data_o (pyr_in.data),
      .out_eol_o  (pyr_in.eol),
      .out_eof_o  (pyr_in.eof)
  );

  assign pyr_in.valid       = rd0_valid[0];
  assign grad_i1.valid      = rd0_valid[1];
  assign grad_i1.data       = pyr_in.data;
  assign grad_i1.eol        = pyr_in.eol;
  assign grad_i1.eof        = pyr_in.eof;
  assign iter_flow_in.valid = rd0_valid[2];
  assign iter_flow_in.data  = pyr_in.data;
  assign iter_flow_in.eol   = pyr_in.eol;
  assign iter_flow_in.eof   = pyr_in.eof;

  // ---------------------------------------------------------------------------
  // Read channel 1
  // ---------------------------------------------------------------------------
  logic [1:0] rd1_valid;

  sgof_stream_fan #(
      .Ways(2)
  ) u_rd1_fan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pass_q.flush),
      .sel_i      ({iter_sel_q, sel_first}),
      .sel_next_i ({next_later, next_first}),
      .in_valid_i (rd1.valid),
      .in_ready_o (rd1.ready),
      .in_data_i  (rd1.data),
      .in_eol_i   (rd1.eol),
      .in_eof_i   (rd1.eof),
      .out_valid_o(rd1_valid),
      .out_ready_i({iter_rec_in.ready, warp_coarse.ready}),
      .out_data_o (warp_coarse.data),
      .out_eol_o  (warp_coarse.eol),
      .out_eof_o  (warp_coarse.eof)
  );

  assign warp_coarse.valid = rd1_valid[0];
  assign iter_rec_in.valid = rd1_valid[1];
  assign iter_rec_in.data  = warp_coarse.data;
  assign iter_rec_in.eol   = warp_coarse.eol;
  assign iter_rec_in.eof   = warp_coarse.eof;

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  // Producers write against credits, so an element can spend a cycle here.
  // The readies and credit returns reach the producers a cycle late, which
  // only holds a credit back for that cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr0.valid                <= 1'b0;
      wr1.valid                <= 1'b0;
      wr2.valid                <= 1'b0;
      pyr_lvl1.ready           <= 1'b0;
      pyr_lvl1.credit_ret      <= 1'b0;
      pyr_lvl2.ready           <= 1'b0;
      pyr_lvl2.credit_ret      <= 1'b0;
      pyr_lvl3.ready           <= 1'b0;
      pyr_lvl3.credit_ret      <= 1'b0;
      iter_flow_out.ready      <= 1'b0;
      iter_flow_out.credit_ret <= 1'b0;
      grad_rec.ready           <= 1'b0;
      grad_rec.credit_ret      <= 1'b0;
    end else begin
      wr0.valid                <= sel_pyr ? pyr_lvl1.valid : (sel_level && iter_flow_out.valid);
      wr1.valid                <= sel_pyr ? pyr_lvl2.valid : (sel_first && grad_rec.valid);
      wr2.valid                <= sel_pyr && pyr_lvl3.valid;
      pyr_lvl1.ready           <= next_pyr && wr0.ready;
      pyr_lvl1.credit_ret      <= sel_pyr && wr0.credit_ret;
      pyr_lvl2.ready           <= next_pyr && wr1.ready;
      pyr_lvl2.credit_ret      <= sel_pyr && wr1.credit_ret;
      pyr_lvl3.ready           <= next_pyr && wr2.ready;
      pyr_lvl3.credit_ret      <= sel_pyr && wr2.credit_ret;
      iter_flow_out.ready      <= next_level && wr0.ready;
      iter_flow_out.credit_ret <= sel_level && wr0.credit_ret;
      grad_rec.ready           <= next_first && wr1.ready;
      grad_rec.credit_ret      <= sel_first && wr1.credit_ret;
    end
  end

  always_ff @(posedge clk_i) begin
    wr0.data <= sel_pyr ? pyr_lvl1.data : iter_flow_out.data;
    wr1.data <= sel_pyr ? pyr_lvl2.data : grad_rec.data;
    wr2.data <= pyr_lvl3.data;
  end

  // ---------------------------------------------------------------------------
  // Credit counters of the level passes
  // ---------------------------------------------------------------------------
  // The takes and returns are registered on entry, and a grant leaves from a
  // flop and is registered again at the head. A grant therefore needs
  // CreditSpare credits, one for each take that can be in flight.
  logic [CreditW-1:0] flow_credits;
  logic [CreditW-1:0] rec_credits;
  logic [CreditW-1:0] flow_credits_next;
  logic [CreditW-1:0] rec_credits_next;
  logic               grad_flow_take_q;
  logic               grad_rec_take_q;
  logic               iter_flow_take_q;
  logic               flow_ret_q;
  logic               rec_ret_q;
  logic               flow_take;
  logic               rec_take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grad_flow_take_q <= 1'b0;
      grad_rec_take_q  <= 1'b0;
      iter_flow_take_q <= 1'b0;
      flow_ret_q       <= 1'b0;
      rec_ret_q        <= 1'b0;
    end else begin
      grad_flow_take_q <= grad_flow_take;
      grad_rec_take_q  <= grad_rec_take;
      iter_flow_take_q <= iter_flow_take;
      flow_ret_q       <= wr0.credit_ret;
      rec_ret_q        <= wr1.credit_ret;
    end
  end

  assign flow_take = sel_level && (grad_flow_take_q || iter_flow_take_q);
  assign rec_take  = sel_first && grad_rec_take_q;

  always_comb begin
    if (pass_q.start || pass_q.flush) begin
      flow_credits_next = CreditW'(WrCredits);
      rec_credits_next  = CreditW'(WrCredits);
    end else begin
      flow_credits_next = flow_credits - CreditW'(flow_take) + CreditW'(sel_level && flow_ret_q);
      rec_credits_next  = rec_credits - CreditW'(rec_take) + CreditW'(sel_first && rec_ret_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flow_credits   <= CreditW'(WrCredits);
      rec_credits    <= CreditW'(WrCredits);
      flow_credit_ok <= 1'b0;
      rec_credit_ok  <= 1'b0;
    end else begin
      flow_credits   <= flow_credits_next;
      rec_credits    <= rec_credits_next;
      flow_credit_ok <= next_level && (flow_credits_next >= CreditW'(CreditSpare));
      rec_credit_ok  <= next_first && (rec_credits_next >= CreditW'(CreditSpare));
    end
  end

endmodule
