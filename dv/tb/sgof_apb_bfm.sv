// =============================================================================
// sgof_apb_bfm.sv : APB4 manager bus functional model
// =============================================================================

module sgof_apb_bfm (
    input logic clk_i,
    input logic rst_ni,

    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [11:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  // ===========================================================================
  // Error expectation codes
  // ===========================================================================

  localparam int ExpectOkay = 0;
  localparam int ExpectError = 1;
  localparam int ExpectAny = 2;

  // A transfer that waits longer than max_wait_states for PREADY fails
  int unsigned        idle_cycles = 0;
  int unsigned        max_wait_states = 16;
  bit                 last_error = 1'b0;
  logic        [31:0] last_rdata = '0;
  int unsigned        last_wait_states = 0;
  int unsigned        transfers = 0;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // ===========================================================================
  // Transfer
  // ===========================================================================

  // Tasks are entered right after a rising edge and return right after the
  // edge that ends the access phase, so transfers can run back to back.
  // PSLVERR and PRDATA are taken in the cycle in which PREADY is high.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input int expect_error, output logic [31:0] rdata);
    // Drive at the falling edge and sample before the rising edge, so that
    // a transfer that follows another in the same time step cannot lose its
    // setup phase to the previous transfer's release.
    @(negedge clk_i);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? data : 32'h0;
    pstrb_o   = write ? strb : 4'h0;
    pprot_o   = 3'b000;

    @(negedge clk_i);
    penable_o = 1'b1;
    #1;

    // Access phase, held until PREADY is high
    last_wait_states = 0;
    while (pready_i !== 1'b1) begin
      if (pready_i !== 1'b0) $fatal(1, "apb: PREADY unknown at 0x%03h", addr);
      if (last_wait_states == max_wait_states) begin
        $fatal(1, "apb: no PREADY after %0d wait states at 0x%03h", max_wait_states, addr);
      end
      last_wait_states++;
      @(negedge clk_i);
      #1;
    end
    if (pslverr_i !== 1'b0 && pslverr_i !== 1'b1) begin
      $fatal(1, "apb: PSLVERR unknown at 0x%03h", addr);
    end
    last_error = pslverr_i;
    last_rdata = prdata_i;
    rdata      = prdata_i;
    transfers++;
    if (expect_error == ExpectOkay && pslverr_i) begin
      $fatal(1, "apb: unexpected PSLVERR on %s at 0x%03h", write ? "write" : "read", addr);
    end
    if (expect_error == ExpectError && !pslverr_i) begin
      $fatal(1, "apb: PSLVERR expected on %s at 0x%03h", write ? "write" : "read", addr);
    end

    @(posedge clk_i);
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    pwrite_o  <= 1'b0;
    repeat (idle_cycles) @(posedge clk_i);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int expect_err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, expect_err, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, input int expect_err);
    transfer(1'b0, addr, 32'h0, 4'h0, expect_err, data);
  endtask

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!rst_ni && pready_i !== 1'b0) begin
      $fatal(1, "apb: PREADY high while rst_ni is low");
    end
    if (rst_ni && psel_o && penable_o && pready_i && $isunknown(prdata_i) && !pwrite_o) begin
      $fatal(1, "apb: PRDATA unknown at 0x%03h", paddr_o);
    end
  end

endmodule
