// =============================================================================
// sgof_dma_flat.sv : DMA unit with flat ports for layout
// =============================================================================

module sgof_dma_flat
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic clk_i,
    input logic rst_ni,

    // Control
    input  logic                 ctl_stop_i,
    output logic                 ctl_idle_o,
    output logic                 ctl_err_valid_o,
    output dma_err_e             ctl_err_kind_o,
    output logic     [AddrW-1:0] ctl_err_addr_o,

    // Commands
    input  logic     rd0_cmd_valid_i,
    input  dma_cmd_t rd0_cmd_i,
    output logic     rd0_cmd_ready_o,
    output logic     rd0_cmd_done_o,
    input  logic     rd1_cmd_valid_i,
    input  dma_cmd_t rd1_cmd_i,
    output logic     rd1_cmd_ready_o,
    output logic     rd1_cmd_done_o,
    input  logic     wr0_cmd_valid_i,
    input  dma_cmd_t wr0_cmd_i,
    output logic     wr0_cmd_ready_o,
    output logic     wr0_cmd_done_o,
    input  logic     wr1_cmd_valid_i,
    input  dma_cmd_t wr1_cmd_i,
    output logic     wr1_cmd_ready_o,
    output logic     wr1_cmd_done_o,
    input  logic     wr2_cmd_valid_i,
    input  dma_cmd_t wr2_cmd_i,
    output logic     wr2_cmd_ready_o,
    output logic     wr2_cmd_done_o,
    input  logic     fill_cmd_valid_i,
    input  dma_cmd_t fill_cmd_i,
    output logic     fill_cmd_ready_o,
    output logic     fill_cmd_done_o,

    // Read streams
    output logic             rd0_valid_o,
    output logic [ElemW-1:0] rd0_data_o,
    output logic             rd0_eol_o,
    output logic             rd0_eof_o,
    input  logic             rd0_ready_i,
    output logic             rd1_valid_o,
    output logic [ElemW-1:0] rd1_data_o,
    output logic             rd1_eol_o,
    output logic             rd1_eof_o,
    input  logic             rd1_ready_i,

    // Write streams
    input  logic             wr0_valid_i,
    input  logic [ElemW-1:0] wr0_data_i,
    output logic             wr0_ready_o,
    output logic             wr0_credit_ret_o,
    input  logic             wr1_valid_i,
    input  logic [ElemW-1:0] wr1_data_i,
    output logic             wr1_ready_o,
    output logic             wr1_credit_ret_o,
    input  logic             wr2_valid_i,
    input  logic [ElemW-1:0] wr2_data_i,
    output logic             wr2_ready_o,
    output logic             wr2_credit_ret_o,

    // Line fills
    input  logic                fill_req_valid_i,
    output logic                fill_req_ready_o,
    input  logic [   AddrW-1:0] fill_req_addr_i,
    input  logic [         2:0] fill_req_beats_i,
    output logic                fill_rsp_valid_o,
    input  logic                fill_rsp_ready_i,
    output logic [AxiDataW-1:0] fill_rsp_data_o,
    output logic                fill_rsp_last_o,

    // AXI4 manager, write address
    output logic [AxiIdW-1:0] m_axi_awid_o,
    output logic [ AddrW-1:0] m_axi_awaddr_o,
    output logic [       7:0] m_axi_awlen_o,
    output logic [       2:0] m_axi_awsize_o,
    output logic [       1:0] m_axi_awburst_o,
    output logic              m_axi_awlock_o,
    output logic [       3:0] m_axi_awcache_o,
    output logic [       2:0] m_axi_awprot_o,
    output logic [       3:0] m_axi_awqos_o,
    output logic              m_axi_awvalid_o,
    input  logic              m_axi_awready_i,

    // AXI4 manager, write data
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    // AXI4 manager, write response
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,

    // AXI4 manager, read address
    output logic [AxiIdW-1:0] m_axi_arid_o,
    output logic [ AddrW-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    output logic              m_axi_arlock_o,
    output logic [       3:0] m_axi_arcache_o,
    output logic [       2:0] m_axi_arprot_o,
    output logic [       3:0] m_axi_arqos_o,
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,

    // AXI4 manager, read data
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  sgof_dma_ctl_if ctl ();
  sgof_dma_cmd_if rd0_cmd ();
  sgof_dma_cmd_if rd1_cmd ();
  sgof_dma_cmd_if wr0_cmd ();
  sgof_dma_cmd_if wr1_cmd ();
  sgof_dma_cmd_if wr2_cmd ();
  sgof_dma_cmd_if fill_cmd ();
  sgof_stream_if rd0 ();
  sgof_stream_if rd1 ();
  sgof_wr_if wr0 ();
  sgof_wr_if wr1 ();
  sgof_wr_if wr2 ();
  sgof_fill_if fill ();

  // Control
  assign ctl.stop         = ctl_stop_i;
  assign ctl_idle_o       = ctl.idle;
  assign ctl_err_valid_o  = ctl.err_valid;
  assign ctl_err_kind_o   = ctl.err_kind;
  assign ctl_err_addr_o   = ctl.err_addr;

  // Commands
  assign rd0_cmd.valid    = rd0_cmd_valid_i;
  assign rd0_cmd.cmd      = rd0_cmd_i;
  assign rd0_cmd_ready_o  = rd0_cmd.ready;
  assign rd0_cmd_done_o   = rd0_cmd.done;
  assign rd1_cmd.valid    = rd1_cmd_valid_i;
  assign rd1_cmd.cmd      = rd1_cmd_i;
  assign rd1_cmd_ready_o  = rd1_cmd.ready;
  assign rd1_cmd_done_o   = rd1_cmd.done;
  assign wr0_cmd.valid    = wr0_cmd_valid_i;
  assign wr0_cmd.cmd      = wr0_cmd_i;
  assign wr0_cmd_ready_o  = wr0_cmd.ready;
  assign wr0_cmd_done_o   = wr0_cmd.done;
  assign wr1_cmd.valid    = wr1_cmd_valid_i;
  assign wr1_cmd.cmd      = wr1_cmd_i;
  assign wr1_cmd_ready_o  = wr1_cmd.ready;
  assign wr1_cmd_done_o   = wr1_cmd.done;
  assign wr2_cmd.valid    = wr2_cmd_valid_i;
  assign wr2_cmd.cmd      = wr2_cmd_i;
  assign wr2_cmd_ready_o  = wr2_cmd.ready;
  assign wr2_cmd_done_o   = wr2_cmd.done;
  assign fill_cmd.valid   = fill_cmd_valid_i;
  assign fill_cmd.cmd     = fill_cmd_i;
  assign fill_cmd_ready_o = fill_cmd.ready;
  assign fill_cmd_done_o  = fill_cmd.done;

  // Read streams
  assign rd0_valid_o      = rd0.valid;
  assign rd0_data_o       = rd0.data;
  assign rd0_eol_o        = rd0.eol;
  assign rd0_eof_o        = rd0.eof;
  assign rd0.ready        = rd0_ready_i;
  assign rd1_valid_o      = rd1.valid;
  assign rd1_data_o       = rd1.data;
  assign rd1_eol_o        = rd1.eol;
  assign rd1_eof_o        = rd1.eof;
  assign rd1.ready        = rd1_ready_i;

  // Write streams
  assign wr0.valid        = wr0_valid_i;
  assign wr0.data         = wr0_data_i;
  assign wr0_ready_o      = wr0.ready;
  assign wr0_credit_ret_o = wr0.credit_ret;
  assign wr1.valid        = wr1_valid_i;
  assign wr1.data         = wr1_data_i;
  assign wr1_ready_o      = wr1.ready;
  assign wr1_credit_ret_o = wr1.credit_ret;
  assign wr2.valid        = wr2_valid_i;
  assign wr2.data         = wr2_data_i;
  assign wr2_ready_o      = wr2.ready;
  assign wr2_credit_ret_o = wr2.credit_ret;

  // Line fills
  assign fill.req_valid   = fill_req_valid_i;
  assign fill_req_ready_o = fill.req_ready;
  assign fill.req_addr    = fill_req_addr_i;
  assign fill.req_beats   = fill_req_beats_i;
  assign fill_rsp_valid_o = fill.rsp_valid;
  assign fill.rsp_ready   = fill_rsp_ready_i;
  assign fill_rsp_data_o  = fill.rsp_data;
  assign fill_rsp_last_o  = fill.rsp_last;

  sgof_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctl            (ctl),
      .rd0_cmd        (rd0_cmd),
      .rd1_cmd        (rd1_cmd),
      .wr0_cmd        (wr0_cmd),
      .wr1_cmd        (wr1_cmd),
      .wr2_cmd        (wr2_cmd),
      .fill_cmd       (fill_cmd),
      .rd0            (rd0),
      .rd1            (rd1),
      .wr0            (wr0),
      .wr1            (wr1),
      .wr2            (wr2),
      .fill           (fill),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

endmodule
