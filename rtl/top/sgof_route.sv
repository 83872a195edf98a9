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

  logic sel_pyr;
  logic sel_first;
  logic sel_later;
  logic sel_level;

  assign sel_pyr   = (pass.cfg.kind == PassPyr);
  assign sel_first = (pass.cfg.kind == PassFirst);
  assign sel_later = (pass.cfg.kind == PassLater);
  assign sel_level = sel_first || sel_later;

  // ---------------------------------------------------------------------------
  // Read channel 0
  // ---------------------------------------------------------------------------
  assign pyr_in.valid       = rd0.valid && sel_pyr;
  assign pyr_in.data        = rd0.data;
  assign pyr_in.eol         = rd0.eol;
  assign pyr_in.eof         = rd0.eof;
  assign grad_i1.valid      = rd0.valid && sel_first;
  assign grad_i1.data       = rd0.data;
  assign grad_i1.eol        = rd0.eol;
  assign grad_i1.eof        = rd0.eof;
  assign iter_flow_in.valid = rd0.valid && sel_later;
  assign iter_flow_in.data  = rd0.data;
  assign iter_flow_in.eol   = rd0.eol;
  assign iter_flow_in.eof   = rd0.eof;

  assign rd0.ready = (sel_pyr && pyr_in.ready) || (sel_first && grad_i1.ready)
      || (sel_later && iter_flow_in.ready);

  // ---------------------------------------------------------------------------
  // Read channel 1
  // ---------------------------------------------------------------------------
  assign warp_coarse.valid = rd1.valid && sel_first;
  assign warp_coarse.data  = rd1.data;
  assign warp_coarse.eol   = rd1.eol;
  assign warp_coarse.eof   = rd1.eof;
  assign iter_rec_in.valid = rd1.valid && sel_later;
  assign iter_rec_in.data  = rd1.data;
  assign iter_rec_in.eol   = rd1.eol;
  assign iter_rec_in.eof   = rd1.eof;

  assign rd1.ready = (sel_first && warp_coarse.ready) || (sel_later && iter_rec_in.ready);

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  assign wr0.valid = sel_pyr ? pyr_lvl1.valid : (sel_level && iter_flow_out.valid);
  assign wr0.data  = sel_pyr ? pyr_lvl1.data : iter_flow_out.data;
  assign wr1.valid = sel_pyr ? pyr_lvl2.valid : (sel_first && grad_rec.valid);
  assign wr1.data  = sel_pyr ? pyr_lvl2.data : grad_rec.data;
  assign wr2.valid = sel_pyr && pyr_lvl3.valid;
  assign wr2.data  = pyr_lvl3.data;

  assign pyr_lvl1.ready           = sel_pyr && wr0.ready;
  assign pyr_lvl1.credit_ret      = sel_pyr && wr0.credit_ret;
  assign pyr_lvl2.ready           = sel_pyr && wr1.ready;
  assign pyr_lvl2.credit_ret      = sel_pyr && wr1.credit_ret;
  assign pyr_lvl3.ready           = sel_pyr && wr2.ready;
  assign pyr_lvl3.credit_ret      = sel_pyr && wr2.credit_ret;
  assign iter_flow_out.ready      = sel_level && wr0.ready;
  assign iter_flow_out.credit_ret = sel_level && wr0.credit_ret;
  assign grad_rec.ready           = sel_first && wr1.ready;
  assign grad_rec.credit_ret      = sel_first && wr1.credit_ret;

  // ---------------------------------------------------------------------------
  // Credit counters of the level passes
  // ---------------------------------------------------------------------------
  logic [CreditW-1:0] flow_credits;
  logic [CreditW-1:0] rec_credits;
  logic               flow_take;
  logic               rec_take;

  assign flow_take = sel_level && (grad_flow_take || iter_flow_take);
  assign rec_take  = sel_first && grad_rec_take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass.start || pass.flush) begin
      flow_credits <= CreditW'(WrCredits);
      rec_credits  <= CreditW'(WrCredits);
    end else begin
      flow_credits <= flow_credits - CreditW'(flow_take) + CreditW'(iter_flow_out.credit_ret);
      rec_credits  <= rec_credits - CreditW'(rec_take) + CreditW'(grad_rec.credit_ret);
    end
  end

  assign flow_credit_ok = sel_level && (flow_credits != '0);
  assign rec_credit_ok  = sel_first && (rec_credits != '0);

endmodule
