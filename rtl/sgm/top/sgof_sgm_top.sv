// =============================================================================
// sgof_sgm_top.sv : stereo disparity engine top level
// =============================================================================

module sgof_sgm_top
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = SgmDefaultMaxWidth,
    parameter int unsigned MAX_DISP  = SgmDefaultMaxDisp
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
  // Unit links
  // ---------------------------------------------------------------------------
  sgof_sgm_job_if    job ();
  sgof_sgm_ctl_if    ctl ();
  sgof_dma_cmd_if    left_cmd ();
  sgof_dma_cmd_if    right_cmd ();
  sgof_dma_cmd_if    even_cmd ();
  sgof_dma_cmd_if    odd_cmd ();
  sgof_dma_ctl_if    dma_ctl ();
  sgof_stream_if     left_stream ();
  sgof_stream_if     right_stream ();
  sgof_wr_if         even_wr ();
  sgof_wr_if         odd_wr ();
  sgof_sgm_census_if census ();
  sgof_sgm_cost_if   cost ();
  sgof_sgm_sum_if    sum ();

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  sgof_sgm_regs #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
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
      .irq_o    (irq_o),
      .job      (job)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  sgof_sgm_seq #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) u_seq (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .job      (job),
      .ctl      (ctl),
      .left_cmd (left_cmd),
      .right_cmd(right_cmd),
      .even_cmd (even_cmd),
      .odd_cmd  (odd_cmd),
      .dma      (dma_ctl)
  );

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  sgof_sgm_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .left_cmd       (left_cmd),
      .right_cmd      (right_cmd),
      .even_cmd       (even_cmd),
      .odd_cmd        (odd_cmd),
      .ctl            (dma_ctl),
      .left_out       (left_stream),
      .right_out      (right_stream),
      .even_in        (even_wr),
      .odd_in         (odd_wr),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o(m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awqos_o(m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o(m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_arqos_o(m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  sgof_sgm_census #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) u_census (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ctl     (ctl),
      .left_in (left_stream),
      .right_in(right_stream),
      .even_wr (even_wr),
      .odd_wr  (odd_wr),
      .out     (census)
  );

  sgof_sgm_cost #(
      .MAX_DISP(MAX_DISP)
  ) u_cost (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctl   (ctl),
      .in    (census),
      .out   (cost)
  );

  sgof_sgm_agg #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) u_agg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctl   (ctl),
      .in    (cost),
      .out   (sum)
  );

  sgof_sgm_select #(
      .MAX_DISP(MAX_DISP)
  ) u_select (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ctl     (ctl),
      .in      (sum),
      .even_out(even_wr),
      .odd_out (odd_wr)
  );

endmodule
