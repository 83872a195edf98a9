// =============================================================================
// sgof_apb_b2b_tb.sv : back-to-back APB transfers on the bare top
// =============================================================================

module sgof_apb_b2b_tb
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 320,
    parameter int unsigned NUM_STAGES = 2,
    parameter int unsigned PYR_LEVELS = 1
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  int unsigned        errors = 0;
  int unsigned        cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  sgof_top #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axi_awid_o   (),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awlock_o (),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_awqos_o  (),
      .m_axi_awvalid_o(),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_wvalid_o (),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (),
      .m_axi_arid_o   (),
      .m_axi_araddr_o (),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arlock_o (),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_arqos_o  (),
      .m_axi_arvalid_o(),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (),
      .irq_o          ()
  );

  sgof_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // Checks
  // Every transfer has exactly one wait state (Sungrebe-OF Interface
  // Datasheet, section 1.1)
  task automatic check_wait(logic [11:0] addr);
    if (u_apb.last_waits != 1) begin
      errors++;
      $display("b2b: 0x%03h took %0d wait states, expected 1", addr, u_apb.last_waits);
    end
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, int expect_err);
    u_apb.apb_write(addr, data, strb, expect_err);
    check_wait(addr);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, logic error);
    logic [31:0] data;
    u_apb.apb_read(addr, data, 2);
    check_wait(addr);
    if (data !== value || u_apb.last_error !== error) begin
      errors++;
      $display("b2b: 0x%03h reads 0x%08h PSLVERR %0b, expected 0x%08h PSLVERR %0b", addr, data,
               u_apb.last_error, value, error);
    end
  endtask

  // Watchdog
  initial begin
    repeat (2000) @(posedge clk);
    $fatal(1, "b2b: watchdog");
  end

  // Sequence with no idle cycle between transfers
  int unsigned first_cycle;
  int unsigned first_transfer;

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    u_apb.idle_cycles = 0;
    first_cycle = cycle;
    first_transfer = u_apb.transfers;

    for (int i = 0; i < 9; i++) begin
      automatic logic [11:0] addr = RegPrevBase + 12'(4 * i);
      write(addr, 32'h1122_3340 + 32'(i << 8), 4'hf, 0);
      expect_read(addr, 32'h1122_3340 + 32'(i << 8), 1'b0);
      write(addr, 32'haabb_ccdd, 4'b0101, 0);
      expect_read(addr, 32'h11bb_33dd + 32'(i << 8), 1'b0);
    end
    write(RegIrqEnable, 32'h5, 4'hf, 0);
    write(RegIrqEnable, 32'h2, 4'hf, 0);
    expect_read(RegIrqEnable, 32'h2, 1'b0);
    expect_read(12'h030, 32'h0, 1'b1);
    expect_read(12'h074, 32'h0, 1'b1);
    write(12'h100, 32'hffff_ffff, 4'hf, 1);
    expect_read(RegId, IdValue, 1'b0);

    // Setup, wait state and access: three cycles a transfer
    if (cycle - first_cycle != 3 * (u_apb.transfers - first_transfer)) begin
      errors++;
      $display("b2b: %0d transfers took %0d cycles, expected three each", u_apb.transfers - first_transfer,
               cycle - first_cycle);
    end

    if (errors != 0) $fatal(1, "b2b: %0d checks failed", errors);
    $display("TB PASS");
    $finish;
  end

endmodule
