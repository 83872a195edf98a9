// =============================================================================
// sgof_apb_bfm_tb.sv : APB BFM against a subordinate with wait states
// =============================================================================

module sgof_apb_bfm_tb;

  localparam int          ExpectAny  = 2;
  localparam int          NumWords   = 16;
  localparam logic [11:0] ErrorAddr  = 12'h0f0;
  localparam logic [31:0] WaitData   = 32'hdead_beef;
  localparam int          MaxWaits   = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  int unsigned errors = 0;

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

  // ===========================================================================
  // Subordinate model
  // ===========================================================================

  // PREADY rises after waits access cycles. The wait cycles carry a poison
  // PRDATA and the inverse PSLVERR, so a manager that samples early is seen.
  int unsigned waits = 0;
  int unsigned waited = 0;
  logic [31:0] words[NumWords];
  bit          ready_now;
  bit          error_now;

  always_comb begin
    ready_now = psel && penable && waited == waits;
    error_now = paddr == ErrorAddr;
    pready    = ready_now;
    pslverr   = ready_now ? error_now : !error_now;
    prdata    = ready_now && !error_now ? words[paddr[5:2]] : WaitData;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waited <= 0;
    end else if (psel && penable) begin
      waited <= ready_now ? 0 : waited + 1;
      if (ready_now && pwrite && !error_now) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) words[paddr[5:2]][8*b+:8] <= pwdata[8*b+:8];
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, bit error);
    logic [31:0] data;
    u_apb.apb_read(addr, data, ExpectAny);
    if (u_apb.last_aborted || data !== value || u_apb.last_error !== error || u_apb.last_waits != waits) begin
      errors++;
      $display("bfm: %0d waits, 0x%03h read 0x%08h PSLVERR %0b after %0d waits, expected 0x%08h PSLVERR %0b",
               waits, addr, data, u_apb.last_error, u_apb.last_waits, value, error);
    end
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit error);
    u_apb.apb_write(addr, data, strb, ExpectAny);
    if (u_apb.last_aborted || u_apb.last_error !== error || u_apb.last_waits != waits) begin
      errors++;
      $display("bfm: %0d waits, 0x%03h write PSLVERR %0b after %0d waits, expected PSLVERR %0b", waits, addr,
               u_apb.last_error, u_apb.last_waits, error);
    end
  endtask

  initial begin
    repeat (20000) @(posedge clk);
    $fatal(1, "bfm: watchdog");
  end

  initial begin
    logic [31:0] data;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every wait count, back to back and with idle cycles. The count is
    // changed after the edge, because the model takes it at the edge that
    // ends the previous transfer.
    for (int idle = 0; idle <= 2; idle += 2) begin
      u_apb.idle_cycles = idle;
      for (int count = 0; count <= MaxWaits; count++) begin
        waits <= count;
        for (int i = 0; i < NumWords; i++) begin
          expect_write(12'(4 * i), 32'h0101_0101 * (i + 1) + 32'(count), 4'hf, 1'b0);
        end
        for (int i = 0; i < NumWords; i++) expect_read(12'(4 * i), 32'h0101_0101 * (i + 1) + 32'(count), 1'b0);
        expect_write(12'h004, 32'haabb_ccdd, 4'b1010, 1'b0);
        expect_read(12'h004, {8'haa, 8'h02, 8'hcc, 8'h02} + 32'(count), 1'b0);
        expect_read(ErrorAddr, WaitData, 1'b1);
        expect_write(ErrorAddr, 32'h0, 4'hf, 1'b1);
      end
    end

    // Reset in a wait cycle ends the transfer without a response
    u_apb.idle_cycles = 0;
    u_apb.allow_abort = 1'b1;
    waits <= 2;
    fork
      u_apb.apb_read(12'h008, data, ExpectAny);
      begin
        repeat (2) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    #1;
    if (!u_apb.last_aborted) begin
      errors++;
      $display("bfm: a read with reset in its second wait cycle was not given up");
    end
    if (psel !== 1'b0) begin
      errors++;
      $display("bfm: PSEL high after a transfer ended by reset");
    end
    u_apb.allow_abort = 1'b0;
    expect_read(12'h008, words[2], 1'b0);

    if (errors != 0) $fatal(1, "bfm: %0d checks failed", errors);
    $display("bfm: %0d transfers with 0 to %0d wait states", u_apb.transfers, MaxWaits);
    $display("TB PASS");
    $finish;
  end

endmodule
