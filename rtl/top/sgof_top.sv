// =============================================================================
// sgof_top.sv : Sungrebe-OF optical-flow engine
// =============================================================================

module sgof_top
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input  logic                clk_i,
    input  logic                rst_ni,

    // APB4 subordinate
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [11:0]         paddr_i,
    input  logic [31:0]         pwdata_i,
    input  logic [3:0]          pstrb_i,
    input  logic [2:0]          pprot_i,
    output logic [31:0]         prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // AXI4 manager, write address
    output logic [AxiIdW-1:0]   m_axi_awid_o,
    output logic [AddrW-1:0]    m_axi_awaddr_o,
    output logic [7:0]          m_axi_awlen_o,
    output logic [2:0]          m_axi_awsize_o,
    output logic [1:0]          m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [3:0]          m_axi_awcache_o,
    output logic [2:0]          m_axi_awprot_o,
    output logic [3:0]          m_axi_awqos_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,

    // AXI4 manager, write data
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    // AXI4 manager, write response
    input  logic [AxiIdW-1:0]   m_axi_bid_i,
    input  logic [1:0]          m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,

    // AXI4 manager, read address
    output logic [AxiIdW-1:0]   m_axi_arid_o,
    output logic [AddrW-1:0]    m_axi_araddr_o,
    output logic [7:0]          m_axi_arlen_o,
    output logic [2:0]          m_axi_arsize_o,
    output logic [1:0]          m_axi_arburst_o,
    output logic                m_axi_arlock_o,
    output logic [3:0]          m_axi_arcache_o,
    output logic [2:0]          m_axi_arprot_o,
    output logic [3:0]          m_axi_arqos_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,

    // AXI4 manager, read data
    input  logic [AxiIdW-1:0]   m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [1:0]          m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    output logic                irq_o
);

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  sgof_job_if     job ();
  sgof_pass_if    pass ();
  sgof_dma_ctl_if dma_ctl ();

  sgof_dma_cmd_if rd0_cmd ();
  sgof_dma_cmd_if rd1_cmd ();
  sgof_dma_cmd_if wr0_cmd ();
  sgof_dma_cmd_if wr1_cmd ();
  sgof_dma_cmd_if wr2_cmd ();
  sgof_dma_cmd_if fill_cmd ();

  // DMA side of the channels
  sgof_stream_if  rd0 ();
  sgof_stream_if  rd1 ();
  sgof_wr_if      wr0 ();
  sgof_wr_if      wr1 ();
  sgof_wr_if      wr2 ();
  sgof_fill_if    fill ();

  // Unit side of the channels
  sgof_stream_if  pyr_in ();
  sgof_stream_if  grad_i1 ();
  sgof_stream_if  warp_coarse ();
  sgof_stream_if  iter_flow_in ();
  sgof_stream_if  iter_rec_in ();
  sgof_wr_if      pyr_lvl1 ();
  sgof_wr_if      pyr_lvl2 ();
  sgof_wr_if      pyr_lvl3 ();
  sgof_wr_if      grad_rec ();
  sgof_wr_if      iter_flow_out ();

  sgof_warp_if    warp ();
  sgof_beat_if    grad_beat ();

  logic flow_credit_ok;
  logic rec_credit_ok;
  logic grad_flow_take;
  logic grad_rec_take;
  logic iter_flow_take;

  // ---------------------------------------------------------------------------
  // Registers and sequencing
  // ---------------------------------------------------------------------------
  sgof_regs #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .job      (job),
      .irq_o    (irq_o)
  );

  sgof_seq #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .job     (job),
      .pass    (pass),
      .dma_ctl (dma_ctl),
      .rd0_cmd (rd0_cmd),
      .rd1_cmd (rd1_cmd),
      .wr0_cmd (wr0_cmd),
      .wr1_cmd (wr1_cmd),
      .wr2_cmd (wr2_cmd),
      .fill_cmd(fill_cmd)
  );

  // ---------------------------------------------------------------------------
  // Memory system
  // ---------------------------------------------------------------------------
  sgof_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctl            (dma_ctl),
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

  sgof_route u_route (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pass            (pass),
      .rd0             (rd0),
      .rd1             (rd1),
      .wr0             (wr0),
      .wr1             (wr1),
      .wr2             (wr2),
      .pyr_in          (pyr_in),
      .grad_i1         (grad_i1),
      .warp_coarse     (warp_coarse),
      .iter_flow_in    (iter_flow_in),
      .iter_rec_in     (iter_rec_in),
      .pyr_lvl1        (pyr_lvl1),
      .pyr_lvl2        (pyr_lvl2),
      .pyr_lvl3        (pyr_lvl3),
      .grad_rec        (grad_rec),
      .iter_flow_out   (iter_flow_out),
      .grad_flow_take  (grad_flow_take),
      .grad_rec_take   (grad_rec_take),
      .iter_flow_take  (iter_flow_take),
      .flow_credit_ok  (flow_credit_ok),
      .rec_credit_ok   (rec_credit_ok)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  sgof_pyr #(
      .MAX_WIDTH (MAX_WIDTH),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_pyr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pass  (pass),
      .src   (pyr_in),
      .lvl1  (pyr_lvl1),
      .lvl2  (pyr_lvl2),
      .lvl3  (pyr_lvl3)
  );

  sgof_warp #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_warp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pass  (pass),
      .coarse(warp_coarse),
      .fill  (fill),
      .out   (warp)
  );

  sgof_grad #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES)
  ) u_grad (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pass         (pass),
      .i1           (grad_i1),
      .warp         (warp),
      .rec          (grad_rec),
      .out               (grad_beat),
      .flow_credit_ok_i  (flow_credit_ok),
      .rec_credit_ok_i   (rec_credit_ok),
      .flow_credit_take_o(grad_flow_take),
      .rec_credit_take_o (grad_rec_take)
  );

  sgof_iter #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES)
  ) u_iter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pass         (pass),
      .in           (grad_beat),
      .flow_in      (iter_flow_in),
      .rec_in       (iter_rec_in),
      .flow_out          (iter_flow_out),
      .flow_credit_ok_i  (flow_credit_ok),
      .flow_credit_take_o(iter_flow_take)
  );

endmodule
