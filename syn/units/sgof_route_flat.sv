// =============================================================================
// sgof_route_flat.sv : channel router with flat ports for layout
// =============================================================================

module sgof_route_flat
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass control
    input logic      pass_start_i,
    input logic      pass_flush_i,
    input pass_cfg_t pass_cfg_i,

    // DMA read streams
    input  logic             rd0_valid_i,
    input  logic [ElemW-1:0] rd0_data_i,
    input  logic             rd0_eol_i,
    input  logic             rd0_eof_i,
    output logic             rd0_ready_o,
    input  logic             rd1_valid_i,
    input  logic [ElemW-1:0] rd1_data_i,
    input  logic             rd1_eol_i,
    input  logic             rd1_eof_i,
    output logic             rd1_ready_o,

    // DMA write streams
    output logic             wr0_valid_o,
    output logic [ElemW-1:0] wr0_data_o,
    input  logic             wr0_ready_i,
    input  logic             wr0_credit_ret_i,
    output logic             wr1_valid_o,
    output logic [ElemW-1:0] wr1_data_o,
    input  logic             wr1_ready_i,
    input  logic             wr1_credit_ret_i,
    output logic             wr2_valid_o,
    output logic [ElemW-1:0] wr2_data_o,
    input  logic             wr2_ready_i,
    input  logic             wr2_credit_ret_i,

    // Unit read streams
    output logic             pyr_in_valid_o,
    output logic [ElemW-1:0] pyr_in_data_o,
    output logic             pyr_in_eol_o,
    output logic             pyr_in_eof_o,
    input  logic             pyr_in_ready_i,
    output logic             grad_i1_valid_o,
    output logic [ElemW-1:0] grad_i1_data_o,
    output logic             grad_i1_eol_o,
    output logic             grad_i1_eof_o,
    input  logic             grad_i1_ready_i,
    output logic             warp_coarse_valid_o,
    output logic [ElemW-1:0] warp_coarse_data_o,
    output logic             warp_coarse_eol_o,
    output logic             warp_coarse_eof_o,
    input  logic             warp_coarse_ready_i,
    output logic             iter_flow_in_valid_o,
    output logic [ElemW-1:0] iter_flow_in_data_o,
    output logic             iter_flow_in_eol_o,
    output logic             iter_flow_in_eof_o,
    input  logic             iter_flow_in_ready_i,
    output logic             iter_rec_in_valid_o,
    output logic [ElemW-1:0] iter_rec_in_data_o,
    output logic             iter_rec_in_eol_o,
    output logic             iter_rec_in_eof_o,
    input  logic             iter_rec_in_ready_i,

    // Unit write streams
    input  logic             pyr_lvl1_valid_i,
    input  logic [ElemW-1:0] pyr_lvl1_data_i,
    output logic             pyr_lvl1_ready_o,
    output logic             pyr_lvl1_credit_ret_o,
    input  logic             pyr_lvl2_valid_i,
    input  logic [ElemW-1:0] pyr_lvl2_data_i,
    output logic             pyr_lvl2_ready_o,
    output logic             pyr_lvl2_credit_ret_o,
    input  logic             pyr_lvl3_valid_i,
    input  logic [ElemW-1:0] pyr_lvl3_data_i,
    output logic             pyr_lvl3_ready_o,
    output logic             pyr_lvl3_credit_ret_o,
    input  logic             grad_rec_valid_i,
    input  logic [ElemW-1:0] grad_rec_data_i,
    output logic             grad_rec_ready_o,
    output logic             grad_rec_credit_ret_o,
    input  logic             iter_flow_out_valid_i,
    input  logic [ElemW-1:0] iter_flow_out_data_i,
    output logic             iter_flow_out_ready_o,
    output logic             iter_flow_out_credit_ret_o,

    // Datapath head credit
    input  logic grad_flow_take_i,
    input  logic grad_rec_take_i,
    input  logic iter_flow_take_i,
    output logic flow_credit_ok_o,
    output logic rec_credit_ok_o
);

  sgof_pass_if pass ();
  sgof_stream_if rd0 ();
  sgof_stream_if rd1 ();
  sgof_stream_if pyr_in ();
  sgof_stream_if grad_i1 ();
  sgof_stream_if warp_coarse ();
  sgof_stream_if iter_flow_in ();
  sgof_stream_if iter_rec_in ();
  sgof_wr_if wr0 ();
  sgof_wr_if wr1 ();
  sgof_wr_if wr2 ();
  sgof_wr_if pyr_lvl1 ();
  sgof_wr_if pyr_lvl2 ();
  sgof_wr_if pyr_lvl3 ();
  sgof_wr_if grad_rec ();
  sgof_wr_if iter_flow_out ();

  assign pass.start                 = pass_start_i;
  assign pass.flush                 = pass_flush_i;
  assign pass.cfg                   = pass_cfg_i;

  assign rd0.valid                  = rd0_valid_i;
  assign rd0.data                   = rd0_data_i;
  assign rd0.eol                    = rd0_eol_i;
  assign rd0.eof                    = rd0_eof_i;
  assign rd0_ready_o                = rd0.ready;
  assign rd1.valid                  = rd1_valid_i;
  assign rd1.data                   = rd1_data_i;
  assign rd1.eol                    = rd1_eol_i;
  assign rd1.eof                    = rd1_eof_i;
  assign rd1_ready_o                = rd1.ready;

  assign wr0_valid_o                = wr0.valid;
  assign wr0_data_o                 = wr0.data;
  assign wr0.ready                  = wr0_ready_i;
  assign wr0.credit_ret             = wr0_credit_ret_i;
  assign wr1_valid_o                = wr1.valid;
  assign wr1_data_o                 = wr1.data;
  assign wr1.ready                  = wr1_ready_i;
  assign wr1.credit_ret             = wr1_credit_ret_i;
  assign wr2_valid_o                = wr2.valid;
  assign wr2_data_o                 = wr2.data;
  assign wr2.ready                  = wr2_ready_i;
  assign wr2.credit_ret             = wr2_credit_ret_i;

  assign pyr_in_valid_o             = pyr_in.valid;
  assign pyr_in_data_o              = pyr_in.data;
  assign pyr_in_eol_o               = pyr_in.eol;
  assign pyr_in_eof_o               = pyr_in.eof;
  assign pyr_in.ready               = pyr_in_ready_i;
  assign grad_i1_valid_o            = grad_i1.valid;
  assign grad_i1_data_o             = grad_i1.data;
  assign grad_i1_eol_o              = grad_i1.eol;
  assign grad_i1_eof_o              = grad_i1.eof;
  assign grad_i1.ready              = grad_i1_ready_i;
  assign warp_coarse_valid_o        = warp_coarse.valid;
  assign warp_coarse_data_o         = warp_coarse.data;
  assign warp_coarse_eol_o          = warp_coarse.eol;
  assign warp_coarse_eof_o          = warp_coarse.eof;
  assign warp_coarse.ready          = warp_coarse_ready_i;
  assign iter_flow_in_valid_o       = iter_flow_in.valid;
  assign iter_flow_in_data_o        = iter_flow_in.data;
  assign iter_flow_in_eol_o         = iter_flow_in.eol;
  assign iter_flow_in_eof_o         = iter_flow_in.eof;
  assign iter_flow_in.ready         = iter_flow_in_ready_i;
  assign iter_rec_in_valid_o        = iter_rec_in.valid;
  assign iter_rec_in_data_o         = iter_rec_in.data;
  assign iter_rec_in_eol_o          = iter_rec_in.eol;
  assign iter_rec_in_eof_o          = iter_rec_in.eof;
  assign iter_rec_in.ready          = iter_rec_in_ready_i;

  assign pyr_lvl1.valid             = pyr_lvl1_valid_i;
  assign pyr_lvl1.data              = pyr_lvl1_data_i;
  assign pyr_lvl1_ready_o           = pyr_lvl1.ready;
  assign pyr_lvl1_credit_ret_o      = pyr_lvl1.credit_ret;
  assign pyr_lvl2.valid             = pyr_lvl2_valid_i;
  assign pyr_lvl2.data              = pyr_lvl2_data_i;
  assign pyr_lvl2_ready_o           = pyr_lvl2.ready;
  assign pyr_lvl2_credit_ret_o      = pyr_lvl2.credit_ret;
  assign pyr_lvl3.valid             = pyr_lvl3_valid_i;
  assign pyr_lvl3.data              = pyr_lvl3_data_i;
  assign pyr_lvl3_ready_o           = pyr_lvl3.ready;
  assign pyr_lvl3_credit_ret_o      = pyr_lvl3.credit_ret;
  assign grad_rec.valid             = grad_rec_valid_i;
  assign grad_rec.data              = grad_rec_data_i;
  assign grad_rec_ready_o           = grad_rec.ready;
  assign grad_rec_credit_ret_o      = grad_rec.credit_ret;
  assign iter_flow_out.valid        = iter_flow_out_valid_i;
  assign iter_flow_out.data         = iter_flow_out_data_i;
  assign iter_flow_out_ready_o      = iter_flow_out.ready;
  assign iter_flow_out_credit_ret_o = iter_flow_out.credit_ret;

  sgof_route u_route (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pass          (pass),
      .rd0           (rd0),
      .rd1           (rd1),
      .wr0           (wr0),
      .wr1           (wr1),
      .wr2           (wr2),
      .pyr_in        (pyr_in),
      .grad_i1       (grad_i1),
      .warp_coarse   (warp_coarse),
      .iter_flow_in  (iter_flow_in),
      .iter_rec_in   (iter_rec_in),
      .pyr_lvl1      (pyr_lvl1),
      .pyr_lvl2      (pyr_lvl2),
      .pyr_lvl3      (pyr_lvl3),
      .grad_rec      (grad_rec),
      .iter_flow_out (iter_flow_out),
      .grad_flow_take(grad_flow_take_i),
      .grad_rec_take (grad_rec_take_i),
      .iter_flow_take(iter_flow_take_i),
      .flow_credit_ok(flow_credit_ok_o),
      .rec_credit_ok (rec_credit_ok_o)
  );

endmodule
