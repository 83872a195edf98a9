// =============================================================================
// sgof_sgm_dma_tb.sv : stereo DMA unit testbench
// =============================================================================

module sgof_sgm_dma_tb;
  import sgof_pkg::*;
  import sgof_dma_tb_pkg::*;

  // Channel indices of the testbench arrays
  localparam int Left = 0;
  localparam int Right = 1;
  localparam int Even = 2;
  localparam int Odd = 3;
  localparam int NumCh = 4;

  // Elements per clock of every stream at 100 cycles of latency
  localparam real RateTarget = 0.95;

  // Bus errors reach the sequencer in the second cycle after their response
  localparam int unsigned ErrReportCycles = 2;

  typedef struct {
    logic [63:0] data;
    bit          eol;
    bit          eof;
  } elem_t;

  typedef struct {
    dma_err_e        kind;
    longint unsigned addr;
  } err_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 100_000;
  string test_name;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test and memory
  // ---------------------------------------------------------------------------
  sgof_dma_ctl_if ctl ();
  sgof_dma_cmd_if left_cmd ();
  sgof_dma_cmd_if right_cmd ();
  sgof_dma_cmd_if even_cmd ();
  sgof_dma_cmd_if odd_cmd ();
  sgof_stream_if left_out ();
  sgof_stream_if right_out ();
  sgof_wr_if even_in ();
  sgof_wr_if odd_in ();

  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  sgof_sgm_dma u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .left_cmd       (left_cmd),
      .right_cmd      (right_cmd),
      .even_cmd       (even_cmd),
      .odd_cmd        (odd_cmd),
      .ctl            (ctl),
      .left_out       (left_out),
      .right_out      (right_out),
      .even_in        (even_in),
      .odd_in         (odd_in),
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
      .m_axi_rready_o (rready)
  );

  sgof_dma_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  // ---------------------------------------------------------------------------
  // Testbench side of the interfaces
  // ---------------------------------------------------------------------------
  logic            stop = 1'b0;
  logic            cmd_valid   [NumCh];
  dma_cmd_t        cmd_data    [NumCh];
  logic            cmd_ready   [NumCh];
  logic            cmd_done    [NumCh];

  logic            rd_valid    [    2];
  logic            rd_ready    [    2];
  logic     [63:0] rd_data     [    2];
  logic            rd_eol      [    2];
  logic            rd_eof      [    2];

  logic            wr_valid    [    2];
  logic     [63:0] wr_data     [    2];
  logic            wr_ready    [    2];
  logic            wr_credit   [    2];

  assign ctl.stop         = stop;

  assign left_cmd.valid   = cmd_valid[Left];
  assign left_cmd.cmd     = cmd_data[Left];
  assign right_cmd.valid  = cmd_valid[Right];
  assign right_cmd.cmd    = cmd_data[Right];
  assign even_cmd.valid   = cmd_valid[Even];
  assign even_cmd.cmd     = cmd_data[Even];
  assign odd_cmd.valid    = cmd_valid[Odd];
  assign odd_cmd.cmd      = cmd_data[Odd];

  assign cmd_ready[Left]  = left_cmd.ready;
  assign cmd_ready[Right] = right_cmd.ready;
  assign cmd_ready[Even]  = even_cmd.ready;
  assign cmd_ready[Odd]   = odd_cmd.ready;
  assign cmd_done[Left]   = left_cmd.done;
  assign cmd_done[Right]  = right_cmd.done;
  assign cmd_done[Even]   = even_cmd.done;
  assign cmd_done[Odd]    = odd_cmd.done;

  assign rd_valid[0]      = left_out.valid;
  assign rd_data[0]       = left_out.data;
  assign rd_eol[0]        = left_out.eol;
  assign rd_eof[0]        = left_out.eof;
  assign left_out.ready   = rd_ready[0];
  assign rd_valid[1]      = right_out.valid;
  assign rd_data[1]       = right_out.data;
  assign rd_eol[1]        = right_out.eol;
  assign rd_eof[1]        = right_out.eof;
  assign right_out.ready  = rd_ready[1];

  assign even_in.valid    = wr_valid[0];
  assign even_in.data     = wr_data[0];
  assign wr_ready[0]      = even_in.ready;
  assign wr_credit[0]     = even_in.credit_ret;
  assign odd_in.valid     = wr_valid[1];
  assign odd_in.data      = wr_data[1];
  assign wr_ready[1]      = odd_in.ready;
  assign wr_credit[1]     = odd_in.credit_ret;

  // ---------------------------------------------------------------------------
  // Expected model state
  // ---------------------------------------------------------------------------
  elem_t               rd_expect     [    2]                           [$];
  int unsigned         rd_stall      [    2] = '{0, 0};
  int unsigned         rd_seen       [    2] = '{0, 0};
  longint              rd_first      [    2] = '{-1, -1};
  longint              rd_last       [    2] = '{0, 0};

  logic         [63:0] wr_queue      [    2]                           [$];
  int                  wr_credits    [    2] = '{WrCredits, WrCredits};
  int unsigned         wr_stall      [    2] = '{0, 0};
  bit                  wr_refill = 0;
  longint              wr_first      [    2] = '{-1, -1};
  longint              wr_last       [    2] = '{0, 0};
  int unsigned         wr_sent       [    2] = '{0, 0};

  byte unsigned        expect_image  [longint unsigned];

  int unsigned         done_count    [NumCh] = '{0, 0, 0, 0};
  err_t                errors        [    $];

  // ---------------------------------------------------------------------------
  // Read consumers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        rd_ready[ch] <= 1'b0;
        rd_expect[ch].delete();
      end
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (rd_valid[ch] && rd_ready[ch]) begin
          elem_t expected;
          if (rd_expect[ch].size() == 0) begin
            $fatal(1, "read %0d: element %h with nothing expected", ch, rd_data[ch]);
          end
          expected = rd_expect[ch].pop_front();
          if (rd_data[ch] !== expected.data || rd_eol[ch] !== expected.eol
              || rd_eof[ch] !== expected.eof) begin
            $fatal(1, "read %0d: element %0d is %h eol %0d eof %0d, expected %h eol %0d eof %0d", ch,
                   rd_seen[ch], rd_data[ch], rd_eol[ch], rd_eof[ch], expected.data, expected.eol,
                   expected.eof);
          end
          if (rd_first[ch] < 0) begin
            rd_first[ch] = longint'(cycle);
          end
          rd_last[ch] = longint'(cycle);
          rd_seen[ch]++;
        end
        rd_ready[ch] <= ($urandom_range(99) >= rd_stall[ch]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write producers
  // ---------------------------------------------------------------------------
  // Like the select unit, a producer sends only with a credit and never
  // waits on ready
  always @(posedge clk) begin
    if (!rst_n || wr_refill) begin
      for (int ch = 0; ch < 2; ch++) begin
        wr_valid[ch] <= 1'b0;
        wr_credits[ch] = WrCredits;
        wr_queue[ch].delete();
      end
      wr_refill = 0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (wr_valid[ch] && !wr_ready[ch]) begin
          $fatal(1, "write %0d: element pushed while the buffer was full", ch);
        end
        if (wr_credit[ch]) begin
          wr_credits[ch]++;
          if (wr_credits[ch] > int'(WrCredits)) begin
            $fatal(1, "write %0d: credit returned beyond %0d", ch, WrCredits);
          end
        end
        if (wr_queue[ch].size() > 0 && wr_credits[ch] > 0 && $urandom_range(99) >= wr_stall[ch]) begin
          wr_valid[ch] <= 1'b1;
          wr_data[ch]  <= wr_queue[ch].pop_front();
          wr_credits[ch]--;
          if (wr_first[ch] < 0) begin
            wr_first[ch] = longint'(cycle);
          end
          wr_last[ch] = longint'(cycle);
          wr_sent[ch]++;
        end else begin
          wr_valid[ch] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  logic            stop_before;
  logic            stop_before2;
  logic            ar_before;
  logic            aw_before;
  longint unsigned window_lo      [NumCh];
  longint unsigned window_hi      [NumCh];
  int unsigned     rd_out = 0;
  int unsigned     wr_out = 0;
  int unsigned     rd_out_max = 0;
  int unsigned     wr_out_max = 0;

  // Commands as their channels take them from the command registers
  logic            chan_cmd_fire  [NumCh];
  dma_cmd_t        chan_cmd       [NumCh];

  assign chan_cmd_fire[Left]  = u_dut.left_cmd_q.valid && u_dut.left_cmd_q.ready;
  assign chan_cmd_fire[Right] = u_dut.right_cmd_q.valid && u_dut.right_cmd_q.ready;
  assign chan_cmd_fire[Even]  = u_dut.even_cmd_q.valid && u_dut.even_cmd_q.ready;
  assign chan_cmd_fire[Odd]   = u_dut.odd_cmd_q.valid && u_dut.odd_cmd_q.ready;
  assign chan_cmd[Left]       = u_dut.left_cmd_q.cmd;
  assign chan_cmd[Right]      = u_dut.right_cmd_q.cmd;
  assign chan_cmd[Even]       = u_dut.even_cmd_q.cmd;
  assign chan_cmd[Odd]        = u_dut.odd_cmd_q.cmd;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (rst_n) begin
      for (int ch = 0; ch < NumCh; ch++) begin
        if (cmd_done[ch]) begin
          done_count[ch]++;
        end
        if (chan_cmd_fire[ch]) begin
          window_lo[ch] = longint'(chan_cmd[ch].win_lo);
          window_hi[ch] = longint'(chan_cmd[ch].win_hi);
        end
      end
      if (ctl.err_valid) begin
        err_t seen;
        seen.kind = ctl.err_kind;
        seen.addr = longint'(ctl.err_addr);
        errors.push_back(seen);
        $display("[%0d] error %s at %h", cycle, seen.kind.name(), seen.addr);
      end

      // A burst may be loaded in the first stop cycle and show a new VALID
      // in the second, but never later
      if (stop_before2 && stop_before && stop && arvalid && ar_before) begin
        $fatal(1, "read burst at %h issued during stop", araddr);
      end
      if (stop_before2 && stop_before && stop && awvalid && aw_before) begin
        $fatal(1, "write burst at %h issued during stop", awaddr);
      end

      // Bursts outstanding in the memory
      rd_out = rd_out + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      wr_out = wr_out + int'(awvalid && awready) - int'(bvalid && bready);
      if (rd_out > rd_out_max) begin
        rd_out_max = rd_out;
      end
      if (wr_out > wr_out_max) begin
        wr_out_max = wr_out;
      end

      // Windows of the issued bursts
      if (arvalid && arready) begin
        if (arid > 4'd1) begin
          $fatal(1, "read burst with ARID %0d", arid);
        end
        if (longint'(araddr) < window_lo[arid]
            || longint'(araddr) + 16 * (longint'(arlen) + 1) > window_hi[arid]) begin
          $fatal(1, "read burst at %h len %0d leaves the window of ID %0d", araddr, arlen, arid);
        end
      end
      if (awvalid && awready) begin
        bit within_window;
        within_window = 0;
        for (int ch = Even; ch <= Odd; ch++) begin
          if (longint'(awaddr) >= window_lo[ch]
              && longint'(awaddr) + 16 * (longint'(awlen) + 1) <= window_hi[ch]) begin
            within_window = 1;
          end
        end
        if (!within_window) begin
          $fatal(1, "write burst at %h len %0d leaves both write windows", awaddr, awlen);
        end
      end
    end else begin
      rd_out = 0;
      wr_out = 0;
    end
    stop_before  <= stop;
    stop_before2 <= stop_before;
    ar_before    <= !arvalid || arready;
    aw_before    <= !awvalid || awready;
  end

  // Error report latency of the first failing response of a test
  bit          resp_err_seen = 0;
  bit          resp_err_timed = 0;
  int unsigned resp_err_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_err_seen = 0;
    end else begin
      if (resp_err_seen) begin
        resp_err_wait++;
        if (ctl.err_valid) begin
          if (resp_err_wait != ErrReportCycles) begin
            $fatal(1, "error reported %0d cycles after its response, expected %0d", resp_err_wait,
                   ErrReportCycles);
          end
          resp_err_seen  = 0;
          resp_err_timed = 1;
        end else if (resp_err_wait >= ErrReportCycles) begin
          $fatal(1, "error response not reported within %0d cycles", ErrReportCycles);
        end
      end
      if (!resp_err_seen && !resp_err_timed
          && ((rvalid && rready && rresp[1]) || (bvalid && bready && bresp[1]))) begin
        resp_err_seen = 1;
        resp_err_wait = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned esize_bytes(elem_size_e esize);
    case (esize)
      Elem1:   return 1;
      Elem2:   return 2;
      Elem4:   return 4;
      default: return 8;
    endcase
  endfunction

  function automatic longint unsigned round16(longint unsigned value);
    return (value + 15) & ~longint'(15);
  endfunction

  // Frames are bytes and the disparity words two bytes
  function automatic dma_cmd_t make_cmd(int ch, longint unsigned base, longint unsigned stride,
                                        int unsigned row_len, int unsigned rows);
    dma_cmd_t cmd;
    cmd.base    = 32'(base);
    cmd.stride  = 32'(stride);
    cmd.row_len = DimW'(row_len);
    cmd.rows    = DimW'(rows);
    cmd.esize   = (ch < Even) ? Elem1 : Elem2;
    cmd.win_lo  = 32'(base);
    cmd.win_hi  = 33'(base + stride * rows);
    return cmd;
  endfunction

  task automatic send_cmd(int ch, dma_cmd_t cmd);
    cmd_valid[ch] <= 1'b1;
    cmd_data[ch]  <= cmd;
    do @(posedge clk); while (!cmd_ready[ch]);
    cmd_valid[ch] <= 1'b0;
  endtask

  task automatic expect_read(int ch, dma_cmd_t cmd);
    int unsigned size;
    size = esize_bytes(cmd.esize);
    for (int y = 0; y < int'(cmd.rows); y++) begin
      for (int x = 0; x < int'(cmd.row_len); x++) begin
        elem_t expected;
        longint unsigned addr;
        addr = longint'(cmd.base) + longint'(y) * longint'(cmd.stride) + longint'(x * size);
        expected.data = '0;
        for (int b = 0; b < int'(size); b++) begin
          expected.data[8*b+:8] = peek(addr + longint'(b));
        end
        expected.eol = (x == int'(cmd.row_len) - 1);
        expected.eof = expected.eol && (y == int'(cmd.rows) - 1);
        rd_expect[ch].push_back(expected);
      end
    end
  endtask

  // Random words for a write, recorded in the expected image. The bits above
  // the element are random too and must be ignored, and the row padding up
  // to the next beat keeps what memory held before.
  task automatic queue_write(int ch, dma_cmd_t cmd);
    int unsigned size;
    size = esize_bytes(cmd.esize);
    for (int y = 0; y < int'(cmd.rows); y++) begin
      longint unsigned row;
      row = longint'(cmd.base) + longint'(y) * longint'(cmd.stride);
      for (
          longint unsigned addr = row + size * cmd.row_len; addr < row + round16(size * cmd.row_len); addr++
      ) begin
        expect_image[addr] = peek(addr);
      end
      for (int x = 0; x < int'(cmd.row_len); x++) begin
        logic [63:0] value;
        longint unsigned addr;
        addr  = row + longint'(x * size);
        value = {$urandom, $urandom};
        for (int b = 0; b < int'(size); b++) begin
          expect_image[addr+longint'(b)] = value[8*b+:8];
        end
        wr_queue[ch-Even].push_back(value);
      end
    end
  endtask

  task automatic check_write(dma_cmd_t cmd);
    int unsigned row_bytes;
    row_bytes = esize_bytes(cmd.esize) * int'(cmd.row_len);
    for (int y = 0; y < int'(cmd.rows); y++) begin
      longint unsigned row;
      row = longint'(cmd.base) + longint'(y) * longint'(cmd.stride);
      for (longint unsigned addr = row; addr < row + round16(row_bytes); addr++) begin
        byte unsigned want;
        want = expect_image[addr];
        if (peek(addr) != want) begin
          $fatal(1, "memory at %h is %h, expected %h (row %0d)", addr, peek(addr), want, y);
        end
      end
    end
  endtask

  task automatic wait_done(int ch, int unsigned count);
    while (done_count[ch] < count) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    do @(posedge clk); while (!ctl.idle);
  endtask

  task automatic run_read(int ch, dma_cmd_t cmd);
    int unsigned count_before;
    count_before = done_count[ch];
    expect_read(ch, cmd);
    send_cmd(ch, cmd);
    wait_done(ch, count_before + 1);
    if (rd_expect[ch].size() != 0) begin
      $fatal(1, "read %0d: done with %0d elements missing", ch, rd_expect[ch].size());
    end
  endtask

  task automatic run_write(int ch, dma_cmd_t cmd);
    int unsigned count_before;
    count_before = done_count[ch];
    send_cmd(ch, cmd);
    queue_write(ch, cmd);
    wait_done(ch, count_before + 1);
    check_write(cmd);
  endtask

  task automatic run_all(dma_cmd_t cmds[NumCh]);
    fork
      run_read(Left, cmds[Left]);
      run_read(Right, cmds[Right]);
      run_write(Even, cmds[Even]);
      run_write(Odd, cmds[Odd]);
    join
  endtask

  task automatic set_traffic(int unsigned latency, int unsigned gap, int unsigned stall);
    u_mem.latency = latency;
    u_mem.ar_gap  = gap;
    u_mem.aw_gap  = gap;
    u_mem.w_gap   = gap;
    u_mem.r_gap   = gap;
    u_mem.b_gap   = gap;
    rd_stall      = '{stall, stall};
    wr_stall      = '{stall, stall};
  endtask

  // Exactly one error, of the given kind and address
  task automatic expect_error(dma_err_e kind, longint unsigned addr);
    while (errors.size() == 0) begin
      @(posedge clk);
    end
    if (errors[0].kind != kind || errors[0].addr != addr) begin
      $fatal(1, "error %s at %h, expected %s at %h", errors[0].kind.name(), errors[0].addr, kind.name(),
             addr);
    end
  endtask

  // Stop, wait for idle with nothing left in the memory, and release
  task automatic stop_and_drain(int unsigned errors_expected);
    @(posedge clk);
    stop <= 1'b1;
    wait_idle();
    if (u_mem.reads_pending() != 0 || u_mem.writes_pending() != 0 || u_mem.w_beats_waiting() != 0) begin
      $fatal(1, "idle with %0d reads, %0d writes and %0d W beats in the memory", u_mem.reads_pending(),
             u_mem.writes_pending(), u_mem.w_beats_waiting());
    end
    repeat (4) @(posedge clk);
    if (!ctl.idle) begin
      $fatal(1, "idle dropped during stop");
    end
    if (errors.size() != errors_expected) begin
      $fatal(1, "%0d errors reported, expected %0d", errors.size(), errors_expected);
    end
    stop <= 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      rd_expect[ch].delete();
    end
    errors.delete();
    wr_refill = 1;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned widths[3] = '{32, 33, 1001};

  // Every width on all four channels at once, memory and streams with random
  // ready
  task automatic test_widths(int unsigned latency);
    set_traffic(latency, 30, 30);
    for (int w = 0; w < 3; w++) begin
      dma_cmd_t cmds[NumCh];
      for (int ch = 0; ch < NumCh; ch++) begin
        longint unsigned stride;
        stride = round16(widths[w] * ((ch < Even) ? 1 : 2)) + 16 * (w + ch);
        cmds[ch] = make_cmd(ch, 64'h1000_0000 + 64'h0100_0000 * w + 64'h0010_0000 * ch + 64'h0FC0, stride,
                            widths[w], 5);
      end
      run_all(cmds);
      $display("width %0d: pass", widths[w]);
    end
  endtask

  // Full rate on all four streams at 100 cycles of latency
  task automatic test_rate();
    dma_cmd_t cmds[NumCh];
    real rate;
    set_traffic(100, 0, 0);
    for (int ch = 0; ch < NumCh; ch++) begin
      cmds[ch] = make_cmd(ch, 64'h2000_0000 + 64'h0100_0000 * ch, 64'h0800, 1001, 8);
    end
    run_all(cmds);
    for (int ch = 0; ch < 2; ch++) begin
      rate = real'(rd_seen[ch]) / real'(rd_last[ch] - rd_first[ch] + 1);
      $display("read %0d: %0d bytes at %0.3f per clock", ch, rd_seen[ch], rate);
      if (rate < RateTarget) begin
        $fatal(1, "read %0d: %0.3f bytes per clock, below %0.2f", ch, rate, RateTarget);
      end
      rate = real'(wr_sent[ch]) / real'(wr_last[ch] - wr_first[ch] + 1);
      $display("write %0d: %0d words at %0.3f per clock", ch, wr_sent[ch], rate);
      if (rate < RateTarget) begin
        $fatal(1, "write %0d: %0.3f words per clock, below %0.2f", ch, rate, RateTarget);
      end
    end
  endtask

  // Long latency, so that every burst slot fills
  task automatic test_outstanding();
    dma_cmd_t cmds[NumCh];
    set_traffic(600, 0, 0);
    for (int ch = 0; ch < NumCh; ch++) begin
      cmds[ch] = make_cmd(ch, 64'h3000_0000 + 64'h0100_0000 * ch, 64'h0800, 1001, 4);
    end
    run_all(cmds);
    $display("at most %0d reads and %0d writes outstanding", rd_out_max, wr_out_max);
    if (rd_out_max != MaxRdOut || wr_out_max != MaxWrOut) begin
      $fatal(1, "at most %0d reads and %0d writes outstanding, expected %0d and %0d", rd_out_max, wr_out_max,
             MaxRdOut, MaxWrOut);
    end
  endtask

  // SLVERR or DECERR on R or on B, then stop and a clean command
  task automatic test_bus_error(int ch, logic [1:0] resp);
    dma_cmd_t cmd;
    dma_cmd_t clean;
    longint unsigned addr;
    set_traffic(30, 10, 10);
    cmd   = make_cmd(ch, 64'h7000_0000 + 64'h0100_0000 * ch, 64'h0800, 1001, 4);
    clean = make_cmd(ch, 64'h7800_0000 + 64'h0100_0000 * ch, 64'h0800, 1001, 4);
    addr  = longint'(cmd.base) + 2 * longint'(cmd.stride);
    if (ch < Even) begin
      u_mem.r_err_addr  = addr;
      u_mem.r_err_resp  = resp;
      u_mem.r_err_armed = 1;
      expect_read(ch, cmd);
      send_cmd(ch, cmd);
      expect_error(DmaErrBus, addr);
      stop_and_drain(1);
      run_read(ch, clean);
    end else begin
      u_mem.b_err_addr  = addr;
      u_mem.b_err_resp  = resp;
      u_mem.b_err_armed = 1;
      send_cmd(ch, cmd);
      queue_write(ch, cmd);
      expect_error(DmaErrBus, addr);
      stop_and_drain(1);
      run_write(ch, clean);
    end
    if (u_mem.r_err_armed || u_mem.b_err_armed) begin
      $fatal(1, "injected error never used");
    end
  endtask

  // Window errors on a read and a write, each followed by a clean command
  task automatic test_window_error();
    dma_cmd_t cmd;
    set_traffic(20, 10, 10);

    // Last row of the right frame outside its window
    cmd = make_cmd(Right, 64'h6000_0000, 64'h0400, 1001, 6);
    cmd.win_hi = 33'(64'h6000_0000 + 64'h400 * 5);
    expect_read(Right, cmd);
    send_cmd(Right, cmd);
    expect_error(DmaErrWindow, 64'h6000_0000 + 64'h400 * 5);
    stop_and_drain(1);
    run_read(Right, make_cmd(Right, 64'h6010_0000, 64'h0400, 1001, 6));

    // First burst of the even rows below its window
    cmd = make_cmd(Even, 64'h6100_0000, 64'h0800, 1001, 4);
    cmd.win_lo = 32'h6100_0010;
    send_cmd(Even, cmd);
    queue_write(Even, cmd);
    expect_error(DmaErrWindow, 64'h6100_0000);
    stop_and_drain(1);
    if (u_mem.aw_count != 0) begin
      $fatal(1, "%0d write bursts issued", u_mem.aw_count);
    end
    run_write(Even, make_cmd(Even, 64'h6110_0000, 64'h0800, 1001, 4));
  endtask

  // Stop with bursts outstanding on every channel, a one-cycle stop, and
  // clean commands after each
  task automatic test_stop_mid();
    dma_cmd_t cmds[NumCh];
    set_traffic(60, 20, 20);
    for (int pass = 0; pass < 2; pass++) begin
      for (int ch = 0; ch < NumCh; ch++) begin
        cmds[ch] = make_cmd(ch, 64'h8000_0000 + 64'h0100_0000 * ch + 64'h0080_0000 * pass, 64'h0800, 1001, 8);
        if (ch < Even) begin
          expect_read(ch, cmds[ch]);
        end
      end
      fork
        send_cmd(Left, cmds[Left]);
        send_cmd(Right, cmds[Right]);
        send_cmd(Even, cmds[Even]);
        send_cmd(Odd, cmds[Odd]);
      join
      queue_write(Even, cmds[Even]);
      queue_write(Odd, cmds[Odd]);
      // Stop mid-command at a cycle with reads and writes in the memory
      repeat (1000) @(posedge clk);
      for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
        if (u_mem.reads_pending() != 0 && u_mem.writes_pending() != 0) begin
          break;
        end
        @(posedge clk);
      end
      if (u_mem.reads_pending() == 0 || u_mem.writes_pending() == 0) begin
        $fatal(1, "stop found %0d reads and %0d writes outstanding", u_mem.reads_pending(),
               u_mem.writes_pending());
      end
      $display("stop with %0d reads and %0d writes outstanding", u_mem.reads_pending(),
               u_mem.writes_pending());
      for (int ch = 0; ch < NumCh; ch++) begin
        done_count[ch] = 0;
      end
      if (pass == 0) begin
        stop_and_drain(0);
      end else begin
        // Channels keep discarding until their own bursts complete
        stop <= 1'b1;
        @(posedge clk);
        stop <= 1'b0;
        wait_idle();
        if (u_mem.reads_pending() != 0 || u_mem.writes_pending() != 0 || u_mem.w_beats_waiting() != 0) begin
          $fatal(1, "idle with %0d reads, %0d writes and %0d W beats in the memory", u_mem.reads_pending(),
                 u_mem.writes_pending(), u_mem.w_beats_waiting());
        end
        for (int ch = 0; ch < 2; ch++) begin
          rd_expect[ch].delete();
        end
        wr_refill = 1;
        @(posedge clk);
      end
      for (int ch = 0; ch < NumCh; ch++) begin
        if (done_count[ch] != 0) begin
          $fatal(1, "channel %0d reported done for a stopped command", ch);
        end
      end
      for (int ch = 0; ch < NumCh; ch++) begin
        cmds[ch] = make_cmd(ch, 64'h8800_0000 + 64'h0100_0000 * ch + 64'h0080_0000 * pass, 64'h0800, 33, 4);
      end
      run_all(cmds);
    end
  endtask

  // Reset during traffic, and a command in the first cycle after it
  task automatic test_reset_mid();
    dma_cmd_t cmds[NumCh];
    set_traffic(40, 10, 10);
    for (int ch = 0; ch < NumCh; ch++) begin
      cmds[ch] = make_cmd(ch, 64'h9000_0000 + 64'h0100_0000 * ch, 64'h0800, 1001, 8);
      if (ch < Even) begin
        expect_read(ch, cmds[ch]);
      end
    end
    fork
      send_cmd(Left, cmds[Left]);
      send_cmd(Right, cmds[Right]);
      send_cmd(Even, cmds[Even]);
      send_cmd(Odd, cmds[Odd]);
    join
    queue_write(Even, cmds[Even]);
    queue_write(Odd, cmds[Odd]);
    repeat (1200) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (arvalid || awvalid || wvalid || rready || bready || left_out.valid || right_out.valid) begin
      $fatal(1, "VALID or READY high during reset");
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      done_count[ch] = 0;
    end
    cmds[Left] = make_cmd(Left, 64'h9800_0000, 64'h0400, 1001, 4);
    cmds[Odd]  = make_cmd(Odd, 64'h9900_0000, 64'h0800, 1001, 4);
    rst_n <= 1'b1;
    cmd_valid[Left] <= 1'b1;
    cmd_data[Left] <= cmds[Left];
    cmd_valid[Odd] <= 1'b1;
    cmd_data[Odd] <= cmds[Odd];
    @(posedge clk);
    if (!cmd_ready[Left] || !cmd_ready[Odd]) begin
      $fatal(1, "command refused in the first cycle after reset");
    end
    cmd_valid[Left] <= 1'b0;
    cmd_valid[Odd]  <= 1'b0;
    expect_read(Left, cmds[Left]);
    queue_write(Odd, cmds[Odd]);
    wait_done(Left, 1);
    wait_done(Odd, 1);
    check_write(cmds[Odd]);
    if (rd_expect[0].size() != 0) begin
      $fatal(1, "read 0: %0d elements missing after reset", rd_expect[0].size());
    end
  endtask

  // Cycle budget of each test, a few times its run
  function automatic longint unsigned cycle_budget(string name);
    case (name)
      "widths_lat1", "widths_lat100": return 100_000;
      "outstanding": return 40_000;
      default: return 30_000;
    endcase
  endfunction

  task automatic run_test(string name);
    case (name)
      "widths_lat1":     test_widths(1);
      "widths_lat100":   test_widths(100);
      "rate":            test_rate();
      "outstanding":     test_outstanding();
      "bus_error_r_slv": test_bus_error(Right, 2'b10);
      "bus_error_r_dec": test_bus_error(Left, 2'b11);
      "bus_error_b_slv": test_bus_error(Even, 2'b10);
      "bus_error_b_dec": test_bus_error(Odd, 2'b11);
      "window_error":    test_window_error();
      "stop_mid":        test_stop_mid();
      "reset_mid":       test_reset_mid();
      default:           $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string seed_name;
    int unsigned seed;

    for (int ch = 0; ch < NumCh; ch++) begin
      cmd_valid[ch] = 1'b0;
      cmd_data[ch]  = '0;
      window_lo[ch] = 0;
      window_hi[ch] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      $fatal(1, "no +test given");
    end
    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = test_name;
    end
    watchdog = cycle_budget(test_name);
    void'($value$plusargs("watchdog=%d", watchdog));
    seed = 32'd2166136261;
    for (int i = 0; i < seed_name.len(); i++) begin
      seed = (seed ^ 32'(seed_name[i])) * 32'd16777619;
    end
    void'($urandom(seed));
    $display("test %s, seed %s (%h)", test_name, seed_name, seed);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_test(test_name);

    if (errors.size() != 0) begin
      $fatal(1, "%0d unexpected errors, first %s at %h", errors.size(), errors[0].kind.name(),
             errors[0].addr);
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (rd_expect[ch].size() != 0) begin
        $fatal(1, "read %0d: %0d elements never delivered", ch, rd_expect[ch].size());
      end
    end
    $display("memory: %0d bytes read, %0d bytes written, %0d cycles", u_mem.rd_bytes, u_mem.wr_bytes, cycle);
    $display("TB PASS");
    $finish;
  end

endmodule
