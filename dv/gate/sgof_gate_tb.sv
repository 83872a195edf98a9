// =============================================================================
// sgof_gate_tb.sv : one flow job on the synthesized netlist in Icarus
// =============================================================================

// Signals the testbench drives change on the falling edge or just after the
// rising edge, and handshakes are sampled on the falling edge, because the
// cell models update their flops in the same time step as the rising edge.
// Unknown bits are found with a reduction XOR, because $isunknown of a
// concatenation reports known bits as unknown in Icarus.
`timescale 1ns / 1ps

module sgof_gate_tb;

  localparam int unsigned AddrW = 32;
  localparam int unsigned DataW = 128;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned IdW = 4;

  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegCplInfo = 12'h020;
  localparam logic [11:0] RegCplPop = 12'h02c;
  localparam logic [31:0] CtrlPush = 32'h1;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned ReadLatency = 12;
  localparam int unsigned Bursts = 16;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned Pages = 256;
  localparam logic [7:0] PoisonByte = 8'hc3;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  longint unsigned             cycle;
  longint unsigned             cycle_limit;

  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic            [     11:0] paddr;
  logic            [     31:0] pwdata;
  logic            [      3:0] pstrb;
  logic            [      2:0] pprot;
  logic            [     31:0] prdata;
  logic                        pready;
  logic                        pslverr;

  logic            [  IdW-1:0] awid;
  logic            [AddrW-1:0] awaddr;
  logic            [      7:0] awlen;
  logic            [      2:0] awsize;
  logic            [      1:0] awburst;
  logic                        awlock;
  logic            [      3:0] awcache;
  logic            [      2:0] awprot;
  logic            [      3:0] awqos;
  logic                        awvalid;
  logic                        awready;
  logic            [DataW-1:0] wdata;
  logic            [StrbW-1:0] wstrb;
  logic                        wlast;
  logic                        wvalid;
  logic                        wready;
  logic            [  IdW-1:0] bid;
  logic            [      1:0] bresp;
  logic                        bvalid;
  logic                        bready;
  logic            [  IdW-1:0] arid;
  logic            [AddrW-1:0] araddr;
  logic            [      7:0] arlen;
  logic            [      2:0] arsize;
  logic            [      1:0] arburst;
  logic                        arlock;
  logic            [      3:0] arcache;
  logic            [      2:0] arprot;
  logic            [      3:0] arqos;
  logic                        arvalid;
  logic                        arready;
  logic            [  IdW-1:0] rid;
  logic            [DataW-1:0] rdata;
  logic            [      1:0] rresp;
  logic                        rlast;
  logic                        rvalid;
  logic                        rready;
  logic                        irq;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  sgof_top u_dut (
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
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arqos_o  (arqos),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------------------
  // Failure and watchdog
  // ---------------------------------------------------------------------------
  int unsigned errors;

  task automatic fail(input string what);
    $display("gate: FAILED at cycle %0d: %s", cycle, what);
    $finish;
  endtask

  always @(negedge clk) begin
    if (cycle > cycle_limit) begin
      fail("cycle watchdog");
    end
  end

  // Control outputs known from the first cycle after reset
  logic checking_known;

  always @(negedge clk) begin
    if (checking_known) begin
      if ((^{pready, pslverr, awvalid, wvalid, bready, arvalid, rready, irq}) === 1'bx) begin
        $display("gate: pready %b pslverr %b awvalid %b wvalid %b bready %b arvalid %b rready %b irq %b",
                 pready, pslverr, awvalid, wvalid, bready, arvalid, rready, irq);
        fail("a control output is unknown after reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sparse byte memory in 4 KiB pages
  // ---------------------------------------------------------------------------
  logic        [19:0] page_tag   [            Pages];
  int unsigned        page_count;
  logic        [ 7:0] mem        [Pages * PageBytes];

  function automatic int unsigned page_of(input logic [AddrW-1:0] addr);
    for (int unsigned page = 0; page < page_count; page++) begin
      if (page_tag[page] == addr[31:12]) begin
        return page;
      end
    end
    if (page_count == Pages) begin
      $display("gate: FAILED, the memory model is out of pages");
      $finish;
    end
    page_tag[page_count] = addr[31:12];
    for (int unsigned offset = 0; offset < PageBytes; offset++) begin
      mem[page_count*PageBytes+offset] = PoisonByte;
    end
    page_count++;
    return page_count - 1;
  endfunction

  function automatic logic [7:0] mem_read(input logic [AddrW-1:0] addr);
    return mem[page_of(addr)*PageBytes+addr[11:0]];
  endfunction

  task automatic mem_write(input logic [AddrW-1:0] addr, input logic [7:0] data);
    mem[page_of(addr)*PageBytes+addr[11:0]] = data;
  endtask

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  string case_dir;

  function automatic logic [3:0] hex_digit(input byte text);
    if (text >= "0" && text <= "9") begin
      return 4'(text - "0");
    end
    if (text >= "a" && text <= "f") begin
      return 4'(text - "a" + 10);
    end
    $display("gate: FAILED, bad hex digit %s", text);
    $finish;
    return 4'h0;
  endfunction

  // Lines of "address bytes" in hex; returns the byte count
  task automatic hex_file(input string name, input bit load, output longint unsigned bytes);
    int           handle;
    int           fields;
    logic  [31:0] address;
    string        text;
    logic  [ 7:0] value;
    bytes  = 0;
    handle = $fopen({case_dir, "/", name}, "r");
    if (handle == 0) begin
      fail({"cannot open ", name});
    end
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(handle, "%h %s\n", address, text);
      if (fields != 2) begin
        if ($feof(handle)) begin
          break;
        end
        fail({"unparsed line in ", name});
      end
      for (int unsigned index = 0; index + 1 < text.len(); index += 2) begin
        value = {hex_digit(text[index]), hex_digit(text[index+1])};
        if (load) begin
          mem_write(address + index / 2, value);
        end else if (mem_read(address + index / 2) !== value) begin
          errors++;
          if (errors <= 10) begin
            $display("gate: %s byte 0x%08h is %02h, expected %02h", name, address + index / 2, mem_read(
                     address + index / 2), value);
          end
        end
        bytes++;
      end
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // APB manager
  // ---------------------------------------------------------------------------
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) begin
      if (pready !== 1'b0) begin
        fail("PREADY unknown in an access");
      end
      @(negedge clk);
    end
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_data;
    logic        error;
    apb_access(1'b1, addr, data, unused_data, error);
    if (error !== 1'b0) begin
      fail($sformatf("write of 0x%03h answered PSLVERR %b", addr, error));
    end
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, 32'h0, data, error);
    if (error !== 1'b0) begin
      fail($sformatf("read of 0x%03h answered PSLVERR %b", addr, error));
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI subordinate: bursts in order, fixed read latency
  // ---------------------------------------------------------------------------
  logic            [AddrW-1:0] rd_addr    [Bursts];
  logic            [      7:0] rd_len     [Bursts];
  logic            [  IdW-1:0] rd_id      [Bursts];
  longint unsigned             rd_ready_at[Bursts];
  int unsigned                 rd_head;
  int unsigned                 rd_count;
  int unsigned                 rd_beat;

  logic            [AddrW-1:0] wr_addr    [Bursts];
  logic            [  IdW-1:0] wr_id      [Bursts];
  int unsigned                 wr_head;
  int unsigned                 wr_count;
  int unsigned                 wr_beat;
  logic            [  IdW-1:0] b_id       [Bursts];
  int unsigned                 b_head;
  int unsigned                 b_count;

  logic                        ar_fire;
  logic                        r_fire;
  logic                        aw_fire;
  logic                        w_fire;
  logic                        b_fire;

  // Handshakes of the coming rising edge
  always @(negedge clk) begin
    ar_fire = rst_n && arvalid === 1'b1 && arready;
    r_fire  = rst_n && rvalid && rready === 1'b1;
    aw_fire = rst_n && awvalid === 1'b1 && awready;
    w_fire  = rst_n && wvalid === 1'b1 && wready;
    b_fire  = rst_n && bvalid && bready === 1'b1;
    if (rst_n && (^{arvalid, awvalid, wvalid, rready, bready}) === 1'bx) begin
      fail("an AXI handshake signal is unknown");
    end
    if (ar_fire && (arsize != 3'd4 || arburst != 2'b01 || araddr[3:0] != 4'h0)) begin
      fail("read burst is not an aligned INCR burst of 16-byte beats");
    end
    if (aw_fire && (awsize != 3'd4 || awburst != 2'b01 || awaddr[3:0] != 4'h0)) begin
      fail("write burst is not an aligned INCR burst of 16-byte beats");
    end
  end

  always @(posedge clk) begin
    int unsigned slot;
    if (ar_fire) begin
      slot              = (rd_head + rd_count) % Bursts;
      rd_addr[slot]     = araddr;
      rd_len[slot]      = arlen;
      rd_id[slot]       = arid;
      rd_ready_at[slot] = cycle + ReadLatency;
      rd_count++;
    end
    if (r_fire) begin
      if (rd_beat == rd_len[rd_head]) begin
        rd_beat = 0;
        rd_head = (rd_head + 1) % Bursts;
        rd_count--;
      end else begin
        rd_beat++;
      end
    end
    if (aw_fire) begin
      slot          = (wr_head + wr_count) % Bursts;
      wr_addr[slot] = awaddr;
      wr_id[slot]   = awid;
      wr_count++;
    end
    if (w_fire) begin
      if (wr_count == 0) begin
        fail("write data ahead of its address, which this model does not take");
      end
      for (int unsigned lane = 0; lane < StrbW; lane++) begin
        if (wstrb[lane]) begin
          mem_write(wr_addr[wr_head] + 16 * wr_beat + lane, wdata[8*lane+:8]);
        end
      end
      if (wlast) begin
        wr_beat = 0;
        b_id[(b_head+b_count)%Bursts] = wr_id[wr_head];
        b_count++;
        wr_head = (wr_head + 1) % Bursts;
        wr_count--;
      end else begin
        wr_beat++;
      end
    end
    if (b_fire) begin
      b_head = (b_head + 1) % Bursts;
      b_count--;
    end

    // Outputs for the next cycle
    arready <= rd_count < Bursts - 1;
    awready <= wr_count < Bursts - 1;
    wready  <= wr_count > 0;
    if (rd_count > 0 && cycle + 1 >= rd_ready_at[rd_head]) begin
      rvalid <= 1'b1;
      rid    <= rd_id[rd_head];
      rlast  <= rd_beat == rd_len[rd_head];
      for (int unsigned lane = 0; lane < StrbW; lane++) begin
        rdata[8*lane+:8] <= mem_read(rd_addr[rd_head] + 16 * rd_beat + lane);
      end
    end else begin
      rvalid <= 1'b0;
      rlast  <= 1'b0;
    end
    bvalid <= b_count > 0;
    bid    <= b_id[b_head];
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    int                     handle;
    int                     fields;
    logic            [11:0] offset;
    logic            [31:0] value;
    logic            [31:0] tag;
    logic            [31:0] info;
    longint unsigned        bytes;
    longint unsigned        start_cycle;

    errors         = 0;
    cycle          = 0;
    cycle_limit    = 400_000;
    checking_known = 1'b0;
    page_count     = 0;
    rd_head        = 0;
    rd_count       = 0;
    rd_beat        = 0;
    wr_head        = 0;
    wr_count       = 0;
    wr_beat        = 0;
    b_head         = 0;
    b_count        = 0;
    ar_fire        = 1'b0;
    r_fire         = 1'b0;
    aw_fire        = 1'b0;
    w_fire         = 1'b0;
    b_fire         = 1'b0;

    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    arready        = 1'b0;
    awready        = 1'b0;
    wready         = 1'b0;
    rvalid         = 1'b0;
    rlast          = 1'b0;
    rid            = '0;
    rdata          = '0;
    rresp          = 2'b00;
    bvalid         = 1'b0;
    bid            = '0;
    bresp          = 2'b00;

    if (!$value$plusargs("case_dir=%s", case_dir)) begin
      fail("+case_dir is needed");
    end
    hex_file("mem.hex", 1'b1, bytes);
    $display("gate: case %s, %0d preload bytes", case_dir, bytes);

    // Reset from an unknown state, then every control output known
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    checking_known = 1'b1;
    repeat (4) @(negedge clk);
    $display("gate: control outputs known after reset");

    // Descriptor and push
    handle = $fopen({case_dir, "/desc.txt"}, "r");
    if (handle == 0) begin
      fail("cannot open desc.txt");
    end
    tag = 32'hx;
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(handle, "%h %h\n", offset, value);
      if (fields != 2) begin
        if ($feof(handle)) begin
          break;
        end
        fail("unparsed line in desc.txt");
      end
      reg_write(offset, value);
      if (offset == 12'h070) begin
        tag = value;
      end
    end
    $fclose(handle);
    start_cycle = cycle;
    reg_write(RegCtrl, CtrlPush);

    // Completion record
    do begin
      repeat (64) @(negedge clk);
      reg_read(RegCplInfo, info);
      if ((^info) === 1'bx) begin
        fail("CPL_INFO has unknown bits");
      end
    end while (!info[31]);
    $display("gate: record tag 0x%04h result %0d after %0d cycles", info[15:0], info[18:16],
             cycle - start_cycle);
    if (info[15:0] !== tag[15:0] || info[18:16] !== 3'd0) begin
      fail("the record is not the job's tag with result DONE");
    end
    reg_write(RegCplPop, 32'h0);

    // Flow field and pyramid word for word
    hex_file("expect_flow.hex", 1'b0, bytes);
    $display("gate: %0d flow bytes compared", bytes);
    if (bytes == 0) begin
      fail("expect_flow.hex holds no bytes");
    end
    hex_file("expect_pyr.hex", 1'b0, bytes);
    $display("gate: %0d pyramid bytes compared", bytes);
    if (errors != 0) begin
      fail($sformatf("%0d bytes differ from the model", errors));
    end
    $display("gate: passed");
    $finish;
  end

endmodule
