// =============================================================================
// sgof_dma_tb.sv : DMA unit testbench
// =============================================================================

module sgof_dma_tb;
  import sgof_pkg::*;
  import sgof_dma_tb_pkg::*;

  // Channel indices of the testbench arrays
  localparam int Rd0 = 0;
  localparam int Rd1 = 1;
  localparam int Wr0 = 2;
  localparam int Wr1 = 3;
  localparam int Wr2 = 4;
  localparam int Fill = 5;
  localparam int NumCmd = 6;

  localparam real RateTarget = 0.95;  // elements per clock, later-pass mix

  // MaxFillOut bursts of four beats cover more than 100 cycles of latency
  localparam real FillRateTarget = 0.9;  // beats per clock

  typedef struct {
    logic [63:0] data;
    bit          eol;
    bit          eof;
  } elem_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } fill_req_t;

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

  sgof_dma u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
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
  logic            cmd_valid      [NumCmd];
  dma_cmd_t        cmd_data       [NumCmd];
  logic            cmd_ready      [NumCmd];
  logic            cmd_done       [NumCmd];

  logic            rd_valid       [     2];
  logic            rd_ready       [     2];
  logic     [63:0] rd_data        [     2];
  logic            rd_eol         [     2];
  logic            rd_eof         [     2];

  logic            wr_valid       [     3];
  logic     [63:0] wr_data        [     3];
  logic            wr_ready       [     3];
  logic            wr_credit      [     3];

  logic            fill_req_valid;
  logic     [31:0] fill_req_addr;
  logic     [ 2:0] fill_req_beats;
  logic            fill_rsp_ready;

  assign ctl.stop        = stop;

  assign rd0_cmd.valid   = cmd_valid[Rd0];
  assign rd0_cmd.cmd     = cmd_data[Rd0];
  assign rd1_cmd.valid   = cmd_valid[Rd1];
  assign rd1_cmd.cmd     = cmd_data[Rd1];
  assign wr0_cmd.valid   = cmd_valid[Wr0];
  assign wr0_cmd.cmd     = cmd_data[Wr0];
  assign wr1_cmd.valid   = cmd_valid[Wr1];
  assign wr1_cmd.cmd     = cmd_data[Wr1];
  assign wr2_cmd.valid   = cmd_valid[Wr2];
  assign wr2_cmd.cmd     = cmd_data[Wr2];
  assign fill_cmd.valid  = cmd_valid[Fill];
  assign fill_cmd.cmd    = cmd_data[Fill];

  assign cmd_ready[Rd0]  = rd0_cmd.ready;
  assign cmd_ready[Rd1]  = rd1_cmd.ready;
  assign cmd_ready[Wr0]  = wr0_cmd.ready;
  assign cmd_ready[Wr1]  = wr1_cmd.ready;
  assign cmd_ready[Wr2]  = wr2_cmd.ready;
  assign cmd_ready[Fill] = fill_cmd.ready;
  assign cmd_done[Rd0]   = rd0_cmd.done;
  assign cmd_done[Rd1]   = rd1_cmd.done;
  assign cmd_done[Wr0]   = wr0_cmd.done;
  assign cmd_done[Wr1]   = wr1_cmd.done;
  assign cmd_done[Wr2]   = wr2_cmd.done;
  assign cmd_done[Fill]  = fill_cmd.done;

  assign rd_valid[0]     = rd0.valid;
  assign rd_data[0]      = rd0.data;
  assign rd_eol[0]       = rd0.eol;
  assign rd_eof[0]       = rd0.eof;
  assign rd0.ready       = rd_ready[0];
  assign rd_valid[1]     = rd1.valid;
  assign rd_data[1]      = rd1.data;
  assign rd_eol[1]       = rd1.eol;
  assign rd_eof[1]       = rd1.eof;
  assign rd1.ready       = rd_ready[1];

  assign wr0.valid       = wr_valid[0];
  assign wr0.data        = wr_data[0];
  assign wr_ready[0]     = wr0.ready;
  assign wr_credit[0]    = wr0.credit_ret;
  assign wr1.valid       = wr_valid[1];
  assign wr1.data        = wr_data[1];
  assign wr_ready[1]     = wr1.ready;
  assign wr_credit[1]    = wr1.credit_ret;
  assign wr2.valid       = wr_valid[2];
  assign wr2.data        = wr_data[2];
  assign wr_ready[2]     = wr2.ready;
  assign wr_credit[2]    = wr2.credit_ret;

  assign fill.req_valid  = fill_req_valid;
  assign fill.req_addr   = fill_req_addr;
  assign fill.req_beats  = fill_req_beats;
  assign fill.rsp_ready  = fill_rsp_ready;

  // ---------------------------------------------------------------------------
  // Expected model state
  // ---------------------------------------------------------------------------
  elem_t                rd_expect             [     2]                                      [$];
  int unsigned          rd_stall              [     2] = '{0, 0};
  int unsigned          rd_seen               [     2] = '{0, 0};
  int unsigned          rd_starved            [     2] = '{0, 0};
  longint               rd_first              [     2] = '{-1, -1};
  longint               rd_last               [     2] = '{0, 0};

  logic         [ 63:0] wr_queue              [     3]                                      [$];
  int                   wr_credits            [     3] = '{WrCredits, WrCredits, WrCredits};
  int unsigned          wr_stall              [     3] = '{0, 0, 0};
  bit                   wr_refill = 0;
  longint               wr_first              [     3] = '{-1, -1, -1};
  longint               wr_last               [     3] = '{0, 0, 0};
  int unsigned          wr_sent               [     3] = '{0, 0, 0};

  byte unsigned         expect_image          [longint unsigned];

  fill_req_t            fill_queue            [     $];
  logic         [127:0] fill_expect_data      [     $];
  bit                   fill_expect_last      [     $];
  int unsigned          fill_stall = 0;
  int unsigned          fill_req_gap = 0;
  int unsigned          fill_beats_seen = 0;
  int unsigned          fill_pending = 0;
  int unsigned          fill_cap = MaxFillOut;
  int unsigned          fill_bursts = 0;
  int unsigned          fill_bursts_max = 0;
  longint               fill_first = -1;
  longint               fill_last = 0;
  bit                   fill_flush = 0;

  int unsigned          done_count            [NumCmd] = '{0, 0, 0, 0, 0, 0};
  err_t                 errors                [     $];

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
            $fatal(1, "rd%0d: element %h with nothing expected", ch, rd_data[ch]);
          end
          expected = rd_expect[ch].pop_front();
          if (rd_data[ch] !== expected.data || rd_eol[ch] !== expected.eol
              || rd_eof[ch] !== expected.eof) begin
            $fatal(1, "rd%0d: element %0d is %h eol %0d eof %0d, expected %h eol %0d eof %0d", ch,
                   rd_seen[ch], rd_data[ch], rd_eol[ch], rd_eof[ch], expected.data, expected.eol,
                   expected.eof);
          end
          if (rd_first[ch] < 0) begin
            rd_first[ch] = longint'(cycle);
          end
          rd_last[ch] = longint'(cycle);
          rd_seen[ch]++;
        end else if (rd_ready[ch] && rd_first[ch] >= 0 && rd_expect[ch].size() != 0) begin
          rd_starved[ch]++;
        end
        rd_ready[ch] <= ($urandom_range(99) >= rd_stall[ch]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write producers, credit based
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || wr_refill) begin
      for (int ch = 0; ch < 3; ch++) begin
        wr_valid[ch] <= 1'b0;
        wr_credits[ch] = WrCredits;
        wr_queue[ch].delete();
      end
      wr_refill = 0;
    end else begin
      for (int ch = 0; ch < 3; ch++) begin
        if (wr_valid[ch] && !wr_ready[ch]) begin
          $fatal(1, "wr%0d: element pushed while the buffer was full", ch);
        end
        if (wr_credit[ch]) begin
          wr_credits[ch]++;
          if (wr_credits[ch] > int'(WrCredits)) begin
            $fatal(1, "wr%0d: credit returned beyond %0d", ch, WrCredits);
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
  // Fill requester
  // ---------------------------------------------------------------------------
  // Like the cache, it keeps at most MaxFillOut requests outstanding and holds
  // rsp_ready high while any is outstanding. Otherwise rsp_ready is random.
  always @(posedge clk) begin
    if (!rst_n || fill_flush) begin
      fill_req_valid <= 1'b0;
      fill_rsp_ready <= 1'b0;
      fill_queue.delete();
      fill_expect_data.delete();
      fill_expect_last.delete();
      fill_pending = 0;
      fill_flush   = 0;
    end else begin
      if (fill.rsp_valid && fill.rsp_ready) begin
        if (fill_expect_data.size() == 0) begin
          $fatal(1, "fill: response with nothing expected");
        end
        if (fill.rsp_data !== fill_expect_data[0] || fill.rsp_last !== fill_expect_last[0]) begin
          $fatal(1, "fill: beat %0d is %h last %0d, expected %h last %0d", fill_beats_seen, fill.rsp_data,
                 fill.rsp_last, fill_expect_data[0], fill_expect_last[0]);
        end
        if (fill_expect_last[0]) begin
          fill_pending--;
        end
        void'(fill_expect_data.pop_front());
        void'(fill_expect_last.pop_front());
        if (fill_first < 0) begin
          fill_first = longint'(cycle);
        end
        fill_last = longint'(cycle);
        fill_beats_seen++;
      end

      if (fill_req_valid && fill.req_ready) begin
        fill_req_t sent;
        sent = fill_queue.pop_front();
        for (int beat = 0; beat < int'(sent.beats); beat++) begin
          fill_expect_data.push_back(peek_beat(sent.addr + longint'(16 * beat)));
          fill_expect_last.push_back(beat == int'(sent.beats) - 1);
        end
        fill_pending++;
      end
      fill_rsp_ready <= (fill_pending != 0) || ($urandom_range(99) >= fill_stall);

      if (!fill_req_valid || fill.req_ready) begin
        if (fill_queue.size() > 0 && fill_pending < fill_cap && $urandom_range(99) >= fill_req_gap) begin
          fill_req_valid <= 1'b1;
          fill_req_addr  <= 32'(fill_queue[0].addr);
          fill_req_beats <= 3'(fill_queue[0].beats);
        end else begin
          fill_req_valid <= 1'b0;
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
  longint unsigned window_lo   [NumCmd];
  longint unsigned window_hi   [NumCmd];

  // Commands as their channels take them from the command registers
  logic            chan_cmd_fire[NumCmd];
  dma_cmd_t        chan_cmd     [NumCmd];

  assign chan_cmd_fire[Rd0]  = u_dut.rd0_cmd_q.valid && u_dut.rd0_cmd_q.ready;
  assign chan_cmd_fire[Rd1]  = u_dut.rd1_cmd_q.valid && u_dut.rd1_cmd_q.ready;
  assign chan_cmd_fire[Wr0]  = u_dut.wr0_cmd_q.valid && u_dut.wr0_cmd_q.ready;
  assign chan_cmd_fire[Wr1]  = u_dut.wr1_cmd_q.valid && u_dut.wr1_cmd_q.ready;
  assign chan_cmd_fire[Wr2]  = u_dut.wr2_cmd_q.valid && u_dut.wr2_cmd_q.ready;
  assign chan_cmd_fire[Fill] = u_dut.fill_cmd_q.valid && u_dut.fill_cmd_q.ready;
  assign chan_cmd[Rd0]       = u_dut.rd0_cmd_q.cmd;
  assign chan_cmd[Rd1]       = u_dut.rd1_cmd_q.cmd;
  assign chan_cmd[Wr0]       = u_dut.wr0_cmd_q.cmd;
  assign chan_cmd[Wr1]       = u_dut.wr1_cmd_q.cmd;
  assign chan_cmd[Wr2]       = u_dut.wr2_cmd_q.cmd;
  assign chan_cmd[Fill]      = u_dut.fill_cmd_q.cmd;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (rst_n) begin
      for (int ch = 0; ch < NumCmd; ch++) begin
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

      // The DMA registers stop, so a burst may still be loaded in the first
      // stop cycle and show a new VALID in the second, but never later
      if (stop_before2 && stop_before && stop && arvalid && ar_before) begin
        $fatal(1, "read burst at %h issued during stop", araddr);
      end
      if (stop_before2 && stop_before && stop && awvalid && aw_before) begin
        $fatal(1, "write burst at %h issued during stop", awaddr);
      end

      // Fill bursts outstanding in the memory
      if (arvalid && arready && arid == FillArId) begin
        fill_bursts++;
      end
      if (rvalid && rready && rlast && rid == FillArId) begin
        fill_bursts--;
      end
      if (fill_bursts > fill_bursts_max) begin
        fill_bursts_max = fill_bursts;
      end

      // Windows of the issued bursts
      if (arvalid && arready) begin
        int ch;
        ch = (arid == FillArId) ? Fill : int'(arid);
        if (longint'(araddr) < window_lo[ch]
            || longint'(araddr) + 16 * (longint'(arlen) + 1) > window_hi[ch]) begin
          $fatal(1, "read burst at %h len %0d leaves window of ID %0d", araddr, arlen, arid);
        end
      end
      if (awvalid && awready) begin
        bit within_window;
        within_window = 0;
        for (int ch = Wr0; ch <= Wr2; ch++) begin
          if (longint'(awaddr) >= window_lo[ch]
              && longint'(awaddr) + 16 * (longint'(awlen) + 1) <= window_hi[ch]) begin
            within_window = 1;
          end
        end
        if (!within_window) begin
          $fatal(1, "write burst at %h len %0d leaves every write window", awaddr, awlen);
        end
      end
    end else begin
      fill_bursts = 0;
    end
    stop_before  <= stop;
    stop_before2 <= stop_before;
    ar_before    <= !arvalid || arready;
    aw_before   <= !awvalid || awready;
  end

  // ---------------------------------------------------------------------------
  // Error report latency
  // ---------------------------------------------------------------------------
  // ctl.err_valid must be high in the second cycle after the R or B handshake
  // of the first error response of a test, so that the sequencer can stop
  // every burst within the five cycles that the interface allows.
  localparam int unsigned ErrReportCycles = 2;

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
  // AR waits
  // ---------------------------------------------------------------------------
  // A request of the AR arbiter waits through the free cycles of the AR
  // register that go to another source. The window counts run only while
  // ar_window is set.
  localparam int unsigned FillArWait = 1;
  localparam int unsigned ChannelArWait = 3;
  localparam int unsigned ChannelBufBeats = 128;

  logic            ar_free;
  logic     [ 2:0] ar_request;
  logic     [ 2:0] ar_granted;
  int unsigned     ar_wait_free   [3] = '{0, 0, 0};
  int unsigned     ar_wait_cycles [3] = '{0, 0, 0};
  int unsigned     ar_wait_max    [3] = '{0, 0, 0};
  int unsigned     fill_wait_cycles_max = 0;
  bit              ar_window = 0;
  int unsigned     window_free = 0;
  int unsigned     window_free_idle = 0;
  int unsigned     window_fills = 0;
  int unsigned     window_contested = 0;

  assign ar_free    = (!arvalid || arready) && !u_dut.stop;
  assign ar_request = {u_dut.ar_req[2], u_dut.ch_req};
  assign ar_granted = u_dut.ar_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_free   = '{0, 0, 0};
      ar_wait_cycles = '{0, 0, 0};
    end else begin
      for (int src = 0; src < 3; src++) begin
        if (!ar_request[src] || ar_granted[src]) begin
          ar_wait_free[src]   = 0;
          ar_wait_cycles[src] = 0;
        end else begin
          ar_wait_cycles[src]++;
          if (ar_free) begin
            ar_wait_free[src]++;
          end
        end
        if (ar_wait_free[src] > ar_wait_max[src]) begin
          ar_wait_max[src] = ar_wait_free[src];
        end
      end
      if (ar_wait_cycles[2] > fill_wait_cycles_max) begin
        fill_wait_cycles_max = ar_wait_cycles[2];
      end
      if (ar_window && ar_free) begin
        window_free++;
        if (ar_request[1:0] == '0) begin
          window_free_idle++;
        end
        if (ar_granted[2]) begin
          window_fills++;
        end
        if (ar_request[2] && ar_request[1:0] != '0) begin
          window_contested++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read slot turn-around
  // ---------------------------------------------------------------------------
  // Cycles from the last R beat of a channel burst that frees one of the
  // MaxRdOut slots to the AR handshake of the next channel burst, counted
  // while slot_window is set, AR is ready and a channel request is waiting.
  localparam int unsigned SlotTurnCycles = 2;

  bit          slot_window = 0;
  int unsigned slot_bursts = 0;
  int unsigned slot_timer = 0;
  bit          slot_timing = 0;
  int unsigned slot_turns = 0;
  int unsigned slot_turn_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_bursts = 0;
      slot_timing = 0;
    end else begin
      if (slot_timing) begin
        slot_timer++;
        if (arvalid && arready && arid != FillArId) begin
          slot_turns++;
          if (slot_timer > slot_turn_max) begin
            slot_turn_max = slot_timer;
          end
          slot_timing = 0;
        end else if (!arready || (arvalid && arid == FillArId)) begin
          slot_timing = 0;
        end
      end
      if (slot_window && !slot_timing && rvalid && rready && rlast && rid != FillArId
          && slot_bursts == MaxRdOut && u_dut.ar_req[1:0] != '0) begin
        slot_timing = 1;
        slot_timer  = 0;
      end
      if (arvalid && arready && arid != FillArId) begin
        slot_bursts++;
      end
      if (rvalid && rready && rlast && rid != FillArId) begin
        slot_bursts--;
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

  function automatic dma_cmd_t make_cmd(longint unsigned base, longint unsigned stride, int unsigned row_len,
                                        int unsigned rows, elem_size_e esize);
    dma_cmd_t cmd;
    cmd.base    = 32'(base);
    cmd.stride  = 32'(stride);
    cmd.row_len = DimW'(row_len);
    cmd.rows    = DimW'(rows);
    cmd.esize   = esize;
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

  // Expected elements of a read, taken from the memory image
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

  // Random elements for a write, recorded in the expected image. The bytes
  // above the element size are random too and must be ignored. The row
  // padding up to the next beat keeps what memory held before the command.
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
        addr  = longint'(cmd.base) + longint'(y) * longint'(cmd.stride) + longint'(x * size);
        value = {$urandom, $urandom};
        for (int b = 0; b < int'(size); b++) begin
          expect_image[addr+longint'(b)] = value[8*b+:8];
        end
        wr_queue[ch-Wr0].push_back(value);
      end
    end
  endtask

  // Row bytes as written, and the row padding up to the next beat untouched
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
      $fatal(1, "rd%0d: done with %0d elements missing", ch, rd_expect[ch].size());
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

  task automatic set_traffic(int unsigned latency, int unsigned gap, int unsigned stall);
    u_mem.latency = latency;
    u_mem.ar_gap  = gap;
    u_mem.aw_gap  = gap;
    u_mem.w_gap   = gap;
    u_mem.r_gap   = gap;
    u_mem.b_gap   = gap;
    rd_stall      = '{stall, stall};
    wr_stall      = '{stall, stall, stall};
    fill_stall    = stall;
  endtask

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
  task automatic stop_and_drain();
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
    stop <= 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      rd_expect[ch].delete();
    end
    errors.delete();
    wr_refill  = 1;
    fill_flush = 1;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int unsigned widths[5] = '{17, 251, 501, 1001, 1920};
  int unsigned size_widths[6] = '{1, 17, 251, 501, 1001, 1920};

  // Every element size and width on all five channels at once
  task automatic test_sizes(elem_size_e esize);
    int unsigned size;
    size = esize_bytes(esize);
    set_traffic(25, 20, 30);
    for (int w = 0; w < 6; w++) begin
      dma_cmd_t cmds[5];
      longint unsigned stride;
      stride = round16(size_widths[w] * size) + 16 * (w + 1);
      for (int ch = 0; ch < 5; ch++) begin
        cmds[ch] = make_cmd(
            64'h1000_0000 + 64'h0100_0000 * longint'(w) + 64'h0010_0000 * longint'(ch),
            stride,
            size_widths[w],
            3,
            esize
        );
      end
      fork
        run_read(Rd0, cmds[0]);
        run_read(Rd1, cmds[1]);
        run_write(Wr0, cmds[2]);
        run_write(Wr1, cmds[3]);
        run_write(Wr2, cmds[4]);
      join
      $display("width %0d, %0d-byte elements: pass", size_widths[w], size);
    end
  endtask

  // 2-byte elements at 100 cycles of latency and 1001-element rows, rate
  // checked on a read and a write channel
  task automatic test_rate_2byte();
    real rate[2];
    set_traffic(100, 0, 0);
    fork
      run_read(Rd0, make_cmd(64'hE000_0000, 64'h0800, 1001, 10, Elem2));
      run_write(Wr2, make_cmd(64'hE100_0000, 64'h0800, 1001, 10, Elem2));
    join
    rate[0] = real'(rd_seen[0]) / real'(rd_last[0] - rd_first[0] + 1);
    rate[1] = real'(wr_sent[2]) / real'(wr_last[2] - wr_first[2] + 1);
    $display("rd0: %0d elements at %0.3f per clock, wr2: %0d elements at %0.3f per clock", rd_seen[0],
             rate[0], wr_sent[2], rate[1]);
    if (rate[0] < RateTarget || rate[1] < RateTarget) begin
      $fatal(1, "2-byte rates %0.3f and %0.3f, below %0.2f", rate[0], rate[1], RateTarget);
    end
  endtask

  // Later-pass mix at 100 cycles of latency, rate checked on both reads
  task automatic test_later_pass_rate();
    dma_cmd_t flow_in;
    dma_cmd_t records;
    dma_cmd_t flow_out;
    real rate[2];
    set_traffic(100, 0, 0);
    flow_in  = make_cmd(64'h2000_0000, 64'h1400, 1280, 8, Elem4);
    records  = make_cmd(64'h2100_0000, 64'h2800, 1280, 8, Elem8);
    flow_out = make_cmd(64'h2200_0000, 64'h1400, 1280, 8, Elem4);
    fork
      run_read(Rd0, flow_in);
      run_read(Rd1, records);
      run_write(Wr0, flow_out);
    join
    for (int ch = 0; ch < 2; ch++) begin
      rate[ch] = real'(rd_seen[ch]) / real'(rd_last[ch] - rd_first[ch] + 1);
      $display("rd%0d: %0d elements at %0.3f per clock", ch, rd_seen[ch], rate[ch]);
      if (rate[ch] < RateTarget) begin
        $fatal(1, "rd%0d: %0.3f elements per clock, below %0.2f", ch, rate[ch], RateTarget);
      end
    end
    $display("wr0: %0d elements at %0.3f per clock", wr_sent[0],
             real'(wr_sent[0]) / real'(wr_last[0] - wr_first[0] + 1));
  endtask

  // Later-pass mix on the reads with every write channel busy, and with the
  // fill port as well if asked, 100 cycles of latency, rate checked on both
  // reads
  task automatic test_all_channels(bit with_fill);
    dma_cmd_t cmds[5];
    dma_cmd_t window;
    real rate;
    set_traffic(100, 0, 0);
    cmds[0] = make_cmd(64'h3000_0000, 64'h1400, 1280, 6, Elem4);
    cmds[1] = make_cmd(64'h3100_0000, 64'h2800, 1280, 6, Elem8);
    cmds[2] = make_cmd(64'h3200_0000, 64'h1400, 1280, 6, Elem4);
    cmds[3] = make_cmd(64'h3300_0000, 64'h2800, 1280, 6, Elem8);
    cmds[4] = make_cmd(64'h3400_0000, 64'h0500, 1280, 6, Elem1);
    window  = make_cmd(64'h3500_0000, 64'h0500, 1280, 64, Elem1);
    send_cmd(Fill, window);
    for (int i = 0; i < (with_fill ? 160 : 0); i++) begin
      fill_req_t req;
      req.beats = 4;
      req.addr  = 64'h3500_0000 + 64'h500 * $urandom_range(63) + 64 * $urandom_range(19);
      fill_queue.push_back(req);
    end
    fill_req_gap = 98;
    fork
      run_read(Rd0, cmds[0]);
      run_read(Rd1, cmds[1]);
      run_write(Wr0, cmds[2]);
      run_write(Wr1, cmds[3]);
      run_write(Wr2, cmds[4]);
    join
    $display("fill: %0d beats during the channel traffic", fill_beats_seen);
    for (int ch = 0; ch < 2; ch++) begin
      rate = real'(rd_seen[ch]) / real'(rd_last[ch] - rd_first[ch] + 1);
      $display("rd%0d: %0d elements at %0.3f per clock", ch, rd_seen[ch], rate);
      if (rate < RateTarget) begin
        $fatal(1, "rd%0d: %0.3f elements per clock, below %0.2f", ch, rate, RateTarget);
      end
    end
    fill_req_gap = 0;
    while (fill_queue.size() != 0 || fill_expect_data.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // First-pass mix: I1 bytes on R0, coarse flow on R1 at a quarter of the
  // pixel rate, I2 line fills, flow and records written, 100 cycles of latency
  task automatic test_first_pass_mix();
    dma_cmd_t cmds[4];
    real rate;
    set_traffic(100, 0, 0);
    rd_stall[1] = 75;
    cmds[0] = make_cmd(64'hA000_0000, 64'h0500, 1280, 8, Elem1);
    cmds[1] = make_cmd(64'hA100_0000, 64'h0A00, 640, 4, Elem4);
    cmds[2] = make_cmd(64'hA200_0000, 64'h1400, 1280, 8, Elem4);
    cmds[3] = make_cmd(64'hA300_0000, 64'h2800, 1280, 8, Elem8);
    send_cmd(Fill, make_cmd(64'hA400_0000, 64'h0500, 1280, 64, Elem1));
    for (int i = 0; i < 200; i++) begin
      fill_req_t req;
      req.beats = 4;
      req.addr  = 64'hA400_0000 + 64'h500 * $urandom_range(63) + 64 * $urandom_range(19);
      fill_queue.push_back(req);
    end
    fill_req_gap = 98;
    fork
      run_read(Rd0, cmds[0]);
      run_read(Rd1, cmds[1]);
      run_write(Wr0, cmds[2]);
      run_write(Wr1, cmds[3]);
    join
    $display("fill: %0d beats during the channel traffic", fill_beats_seen);
    rate = real'(rd_seen[0]) / real'(rd_last[0] - rd_first[0] + 1);
    $display("rd0: %0d elements at %0.3f per clock", rd_seen[0], rate);
    if (rate < RateTarget) begin
      $fatal(1, "rd0: %0.3f elements per clock, below %0.2f", rate, RateTarget);
    end
    fill_req_gap = 0;
    while (fill_queue.size() != 0 || fill_expect_data.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Buffers placed so that rows and fills cross 4 KB boundaries
  task automatic test_cross_4k();
    dma_cmd_t window;
    set_traffic(20, 20, 20);
    for (int e = 0; e < 4; e++) begin
      elem_size_e esize;
      dma_cmd_t   cmds  [5];
      esize = elem_size_e'(e);
      for (int ch = 0; ch < 5; ch++) begin
        cmds[ch] = make_cmd(
            64'h4000_0FC0 + 64'h0010_0000 * (5 * e + ch) - 64'h10 * ch,
            64'h1030 + 64'h10 * ch,
            widths[1+ch%3] / esize_bytes(
                esize
            ) + 3,
            5,
            esize
        );
      end
      fork
        run_read(Rd0, cmds[0]);
        run_read(Rd1, cmds[1]);
        run_write(Wr0, cmds[2]);
        run_write(Wr1, cmds[3]);
        run_write(Wr2, cmds[4]);
      join
    end
    window = make_cmd(64'h4800_0000, 64'h1000, 4096, 4, Elem1);
    send_cmd(Fill, window);
    for (int page = 0; page < 3; page++) begin
      for (int offset = 1; offset <= 4; offset++) begin
        for (int beats = 1; beats <= 4; beats++) begin
          fill_req_t req;
          req.addr  = 64'h4800_0000 + 64'h1000 * (page + 1) - 64'h10 * offset;
          req.beats = beats;
          fill_queue.push_back(req);
        end
      end
    end
    while (fill_queue.size() != 0 || fill_expect_data.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Fill requests of one to four beats among channel reads
  task automatic test_fill_mixed();
    dma_cmd_t window;
    dma_cmd_t reads  [2];
    set_traffic(40, 20, 30);
    window = make_cmd(64'h5000_0000, 64'h0400, 1000, 32, Elem1);
    send_cmd(Fill, window);
    for (int i = 0; i < 300; i++) begin
      fill_req_t req;
      req.beats = $urandom_range(4, 1);
      req.addr  = 64'h5000_0000 + 64'h400 * $urandom_range(31) + 16 * $urandom_range(59);
      fill_queue.push_back(req);
    end
    fill_req_gap = 40;
    reads[0] = make_cmd(64'h5100_0000, 64'h0400, 1001, 8, Elem1);
    reads[1] = make_cmd(64'h5200_0000, 64'h0800, 251, 8, Elem8);
    fork
      run_read(Rd0, reads[0]);
      run_read(Rd1, reads[1]);
    join
    while (fill_queue.size() != 0 || fill_expect_data.size() != 0) begin
      @(posedge clk);
    end
    $display("fill: %0d beats checked", fill_beats_seen);
  endtask

  // Window errors on a read, a write and a fill, each followed by a clean command
  task automatic test_window_error();
    dma_cmd_t  cmd;
    fill_req_t req;
    set_traffic(20, 10, 10);

    // Last row of the read outside its window
    cmd = make_cmd(64'h6000_0000, 64'h0200, 400, 6, Elem1);
    cmd.win_hi = 33'(64'h6000_0000 + 64'h200 * 5);
    expect_read(Rd0, cmd);
    send_cmd(Rd0, cmd);
    expect_error(DmaErrWindow, 64'h6000_0000 + 64'h200 * 5);
    stop_and_drain();
    run_read(Rd0, make_cmd(64'h6010_0000, 64'h0200, 400, 6, Elem1));

    // First burst of the write below its window
    cmd = make_cmd(64'h6100_0000, 64'h0400, 200, 4, Elem4);
    cmd.win_lo = 32'h6100_0010;
    send_cmd(Wr1, cmd);
    queue_write(Wr1, cmd);
    expect_error(DmaErrWindow, 64'h6100_0000);
    stop_and_drain();
    if (u_mem.aw_count != 0) begin
      $fatal(1, "%0d write bursts issued", u_mem.aw_count);
    end
    run_write(Wr1, make_cmd(64'h6110_0000, 64'h0400, 200, 4, Elem4));

    // Fill request just past the window end
    send_cmd(Fill, make_cmd(64'h6200_0000, 64'h0080, 128, 16, Elem1));
    req.addr  = 64'h6200_07F0;
    req.beats = 2;
    fill_queue.push_back(req);
    expect_error(DmaErrWindow, 64'h6200_07F0);
    stop_and_drain();
    send_cmd(Fill, make_cmd(64'h6200_0000, 64'h0080, 128, 16, Elem1));
    req.addr = 64'h6200_07E0;
    fill_queue.push_back(req);
    while (fill_queue.size() != 0 || fill_expect_data.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // SLVERR or DECERR on R or on B, then stop and a clean command
  task automatic test_bus_error(string channel, logic [1:0] resp);
    dma_cmd_t cmd;
    longint unsigned addr;
    set_traffic(30, 10, 10);
    if (channel == "r") begin
      cmd = make_cmd(64'h7000_0000, 64'h1000, 501, 4, Elem8);
      addr = 64'h7000_0000 + 2 * 64'h1000;
      u_mem.r_err_addr = addr;
      u_mem.r_err_resp = resp;
      u_mem.r_err_armed = 1;
      expect_read(Rd1, cmd);
      send_cmd(Rd1, cmd);
      expect_error(DmaErrBus, addr);
      stop_and_drain();
      run_read(Rd1, make_cmd(64'h7010_0000, 64'h1000, 501, 4, Elem8));
    end else begin
      cmd = make_cmd(64'h7100_0000, 64'h0800, 501, 4, Elem4);
      addr = 64'h7100_0000 + 64'h0800;
      u_mem.b_err_addr = addr;
      u_mem.b_err_resp = resp;
      u_mem.b_err_armed = 1;
      send_cmd(Wr0, cmd);
      queue_write(Wr0, cmd);
      expect_error(DmaErrBus, addr);
      stop_and_drain();
      run_write(Wr0, make_cmd(64'h7110_0000, 64'h0800, 501, 4, Elem4));
    end
    if (u_mem.r_err_armed || u_mem.b_err_armed) begin
      $fatal(1, "injected error never used");
    end
  endtask

  // Stop with bursts outstanding on every channel, then a clean command
  task automatic test_stop_mid();
    dma_cmd_t cmds[5];
    dma_cmd_t window;
    set_traffic(60, 20, 20);
    window = make_cmd(64'h8500_0000, 64'h0800, 2000, 64, Elem1);
    send_cmd(Fill, window);
    for (int i = 0; i < 200; i++) begin
      fill_req_t req;
      req.beats = $urandom_range(4, 1);
      req.addr  = 64'h8500_0000 + 64'h800 * $urandom_range(63) + 16 * $urandom_range(120);
      fill_queue.push_back(req);
    end
    for (int ch = 0; ch < 5; ch++) begin
      cmds[ch] = make_cmd(64'h8000_0000 + 64'h0100_0000 * ch, 64'h4000, 1920, 8, Elem8);
      if (ch < 2) begin
        expect_read(ch, cmds[ch]);
      end
    end
    fork
      send_cmd(Rd0, cmds[0]);
      send_cmd(Rd1, cmds[1]);
      send_cmd(Wr0, cmds[2]);
      send_cmd(Wr1, cmds[3]);
      send_cmd(Wr2, cmds[4]);
    join
    for (int ch = Wr0; ch <= Wr2; ch++) begin
      queue_write(ch, cmds[ch]);
    end
    repeat (900) @(posedge clk);
    if (u_mem.reads_pending() == 0 || u_mem.writes_pending() == 0) begin
      $fatal(1, "stop test found %0d reads and %0d writes outstanding", u_mem.reads_pending(),
             u_mem.writes_pending());
    end
    $display("stop with %0d reads and %0d writes outstanding", u_mem.reads_pending(), u_mem.writes_pending());
    stop_and_drain();
    for (int ch = 0; ch < NumCmd; ch++) begin
      if (ch != Fill && done_count[ch] != 0) begin
        $fatal(1, "channel %0d reported done for a stopped command", ch);
      end
    end
    fork
      run_read(Rd0, make_cmd(64'h8800_0000, 64'h0800, 501, 4, Elem4));
      run_read(Rd1, make_cmd(64'h8900_0000, 64'h0800, 251, 4, Elem8));
      run_write(Wr0, make_cmd(64'h8a00_0000, 64'h0800, 501, 4, Elem4));
      run_write(Wr1, make_cmd(64'h8b00_0000, 64'h0800, 251, 4, Elem8));
      run_write(Wr2, make_cmd(64'h8c00_0000, 64'h0800, 1001, 4, Elem1));
    join

    // A stop of one cycle: every channel and the fill port keep discarding
    // until their bursts have completed
    send_cmd(Fill, window);
    queue_fills(64'h8500_0000, 200, 1);
    for (int ch = 0; ch < 5; ch++) begin
      cmds[ch] = make_cmd(64'h8d00_0000 + 64'h0010_0000 * ch, 64'h4000, 1920, 8, Elem8);
      if (ch < 2) begin
        expect_read(ch, cmds[ch]);
      end
    end
    fork
      send_cmd(Rd0, cmds[0]);
      send_cmd(Rd1, cmds[1]);
      send_cmd(Wr0, cmds[2]);
      send_cmd(Wr1, cmds[3]);
      send_cmd(Wr2, cmds[4]);
    join
    for (int ch = Wr0; ch <= Wr2; ch++) begin
      queue_write(ch, cmds[ch]);
    end
    repeat (900) @(posedge clk);
    if (u_mem.reads_pending() == 0 || u_mem.writes_pending() == 0 || fill_bursts == 0) begin
      $fatal(1, "stop pulse found %0d reads, %0d fills and %0d writes outstanding", u_mem.reads_pending(),
             fill_bursts, u_mem.writes_pending());
    end
    for (int ch = 0; ch < NumCmd; ch++) begin
      done_count[ch] = 0;
    end
    stop <= 1'b1;
    @(posedge clk);
    stop <= 1'b0;
    fill_flush = 1;
    wait_idle();
    if (u_mem.reads_pending() != 0 || u_mem.writes_pending() != 0 || u_mem.w_beats_waiting() != 0) begin
      $fatal(1, "idle with %0d reads, %0d writes and %0d W beats in the memory", u_mem.reads_pending(),
             u_mem.writes_pending(), u_mem.w_beats_waiting());
    end
    for (int ch = 0; ch < NumCmd; ch++) begin
      if (done_count[ch] != 0) begin
        $fatal(1, "channel %0d reported done for a stopped command", ch);
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      rd_expect[ch].delete();
    end
    wr_refill = 1;
    @(posedge clk);
    send_cmd(Fill, window);
    queue_fills(64'h8500_0000, 100, 1);
    fork
      run_read(Rd0, make_cmd(64'h8e00_0000, 64'h0800, 501, 4, Elem2));
      run_read(Rd1, make_cmd(64'h8e10_0000, 64'h0800, 251, 4, Elem8));
      run_write(Wr0, make_cmd(64'h8e20_0000, 64'h0800, 501, 4, Elem4));
      run_write(Wr1, make_cmd(64'h8e30_0000, 64'h0800, 1001, 4, Elem2));
      run_write(Wr2, make_cmd(64'h8e40_0000, 64'h0800, 1001, 4, Elem1));
    join
    wait_fills();
  endtask

  // Buffers ending exactly at 2^32, written and read back
  task automatic test_top_of_memory();
    dma_cmd_t bytes;
    dma_cmd_t halves;
    dma_cmd_t words;
    set_traffic(20, 10, 10);
    bytes  = make_cmd(64'hFFF0_0000, 64'h1000, 1001, 256, Elem1);
    halves = make_cmd(64'hFFFF_C000, 64'h0400, 501, 16, Elem2);
    words  = make_cmd(64'hFFFF_8000, 64'h0800, 501, 16, Elem4);
    if (bytes.win_hi != 33'h1_0000_0000 || halves.win_hi != 33'h1_0000_0000
        || words.win_hi != 33'h1_0000_0000) begin
      $fatal(1, "window ends are not at 2^32");
    end
    run_write(Wr0, bytes);
    run_read(Rd0, bytes);
    run_write(Wr1, halves);
    run_read(Rd0, halves);
    run_write(Wr2, words);
    run_read(Rd1, words);
  endtask

  // Reset during traffic, and a command in the first cycle after it
  task automatic test_reset_mid();
    dma_cmd_t cmds[5];
    set_traffic(40, 10, 10);
    for (int ch = 0; ch < 5; ch++) begin
      cmds[ch] = make_cmd(64'h9000_0000 + 64'h0100_0000 * ch, 64'h1000, 1001, 8, Elem4);
      if (ch < 2) begin
        expect_read(ch, cmds[ch]);
      end
    end
    fork
      send_cmd(Rd0, cmds[0]);
      send_cmd(Rd1, cmds[1]);
      send_cmd(Wr0, cmds[2]);
      send_cmd(Wr1, cmds[3]);
      send_cmd(Wr2, cmds[4]);
    join
    for (int ch = Wr0; ch <= Wr2; ch++) begin
      queue_write(ch, cmds[ch]);
    end
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (arvalid || awvalid || wvalid || rready || bready || rd0.valid || rd1.valid) begin
      $fatal(1, "VALID or READY high during reset");
    end
    for (int ch = 0; ch < NumCmd; ch++) begin
      done_count[ch] = 0;
    end
    cmds[0] = make_cmd(64'h9800_0000, 64'h0800, 501, 6, Elem4);
    cmds[2] = make_cmd(64'h9900_0000, 64'h1000, 501, 6, Elem8);
    rst_n <= 1'b1;
    cmd_valid[Rd0] <= 1'b1;
    cmd_data[Rd0] <= cmds[0];
    cmd_valid[Wr0] <= 1'b1;
    cmd_data[Wr0] <= cmds[2];
    @(posedge clk);
    if (!cmd_ready[Rd0] || !cmd_ready[Wr0]) begin
      $fatal(1, "command refused in the first cycle after reset");
    end
    cmd_valid[Rd0] <= 1'b0;
    cmd_valid[Wr0] <= 1'b0;
    expect_read(Rd0, cmds[0]);
    queue_write(Wr0, cmds[2]);
    wait_done(Rd0, 1);
    wait_done(Wr0, 1);
    check_write(cmds[2]);
    if (rd_expect[0].size() != 0) begin
      $fatal(1, "rd0: %0d elements missing after reset", rd_expect[0].size());
    end
  endtask

  // Random fill requests of the given sizes inside a window of 64 rows
  task automatic queue_fills(longint unsigned base, int unsigned count, int unsigned min_beats);
    for (int i = 0; i < int'(count); i++) begin
      fill_req_t req;
      req.beats = $urandom_range(4, min_beats);
      req.addr  = base + 64'h800 * $urandom_range(63) + 16 * $urandom_range(121);
      fill_queue.push_back(req);
    end
  endtask

  task automatic wait_fills();
    while (fill_queue.size() != 0 || fill_expect_data.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Fill bursts at 100 cycles of latency: 4-beat requests with the requester
  // allowed more than MaxFillOut outstanding, so the DMA limit holds, then
  // requests of 1 to 4 beats with AR and R gaps while both channels read
  task automatic test_fill_outstanding();
    real rate;
    set_traffic(100, 0, 0);
    fill_stall = 50;
    fill_cap   = 2 * MaxFillOut;
    send_cmd(Fill, make_cmd(64'hB000_0000, 64'h0800, 2048, 64, Elem1));
    queue_fills(64'hB000_0000, 600, 4);
    wait_fills();
    rate = real'(fill_beats_seen) / real'(fill_last - fill_first + 1);
    $display("fill: %0d beats at %0.3f per clock, at most %0d bursts outstanding", fill_beats_seen, rate,
             fill_bursts_max);
    if (fill_bursts_max != MaxFillOut) begin
      $fatal(1, "fill: at most %0d bursts outstanding, expected %0d", fill_bursts_max, MaxFillOut);
    end
    if (rate < FillRateTarget) begin
      $fatal(1, "fill: %0.3f beats per clock, below %0.2f", rate, FillRateTarget);
    end

    set_traffic(100, 20, 0);
    fill_stall      = 50;
    fill_cap        = MaxFillOut;
    fill_bursts_max = 0;
    queue_fills(64'hB000_0000, 600, 1);
    fork
      run_read(Rd0, make_cmd(64'hB100_0000, 64'h0800, 1001, 8, Elem2));
      run_read(Rd1, make_cmd(64'hB200_0000, 64'h0800, 251, 8, Elem8));
    join
    wait_fills();
    $display("fill: at most %0d bursts outstanding among channel reads", fill_bursts_max);
    if (fill_bursts_max != MaxFillOut) begin
      $fatal(1, "fill: at most %0d bursts outstanding, expected %0d", fill_bursts_max, MaxFillOut);
    end
  endtask

  // First-pass mix at level 1 (2-byte I1 on R0, coarse flow on R1 at a
  // quarter of the pixel rate) while fills keep requesting. With AR always
  // ready the fills reach MaxFillOut bursts, and with AR ready one cycle in
  // ten they would take every AR slot if they had priority. Each channel must
  // deliver an element in nearly every cycle its consumer is ready.
  task automatic test_first_pass_fill_flood(int unsigned ar_gap);
    dma_cmd_t cmds[4];
    real rate;
    set_traffic(100, 0, 0);
    u_mem.ar_gap = ar_gap;
    rd_stall[1] = 75;
    cmds[0] = make_cmd(64'hD000_0000, 64'h0500, 640, 8, Elem2);
    cmds[1] = make_cmd(64'hD100_0000, 64'h0500, 320, 4, Elem4);
    cmds[2] = make_cmd(64'hD200_0000, 64'h0A00, 640, 8, Elem4);
    cmds[3] = make_cmd(64'hD300_0000, 64'h1400, 640, 8, Elem8);
    send_cmd(Fill, make_cmd(64'hD400_0000, 64'h0800, 2048, 64, Elem1));
    queue_fills(64'hD400_0000, 2000, 4);
    fork
      run_read(Rd0, cmds[0]);
      run_read(Rd1, cmds[1]);
      run_write(Wr0, cmds[2]);
      run_write(Wr1, cmds[3]);
    join
    $display("fill: %0d beats, at most %0d bursts outstanding", fill_beats_seen, fill_bursts_max);
    if (fill_queue.size() == 0) begin
      $fatal(1, "fill: requests ran out before the channel traffic ended");
    end
    if (ar_gap == 0 && fill_bursts_max != MaxFillOut) begin
      $fatal(1, "fill: at most %0d bursts outstanding, expected %0d", fill_bursts_max, MaxFillOut);
    end
    for (int ch = 0; ch < 2; ch++) begin
      rate = real'(rd_seen[ch]) / real'(rd_seen[ch] + rd_starved[ch]);
      $display("rd%0d: %0d elements in %0d ready cycles, %0.3f", ch, rd_seen[ch],
               rd_seen[ch] + rd_starved[ch], rate);
      if (rate < RateTarget) begin
        $fatal(1, "rd%0d: %0.3f elements per ready cycle, below %0.2f", ch, rate, RateTarget);
      end
    end
    wait_fills();
  endtask

  // Both channels read 8-byte elements to always-ready consumers while the
  // fill port is flooded with requests. With AR ready in one cycle of twenty
  // the channels are never out of requests, and every fill must still be
  // taken within FillArWait free AR cycles. With AR always ready that is
  // FillArWait cycles.
  task automatic test_fill_wait(int unsigned ar_gap);
    dma_cmd_t cmds[2];
    set_traffic((ar_gap == 0) ? 8 : 40, 0, 0);
    u_mem.ar_gap = ar_gap;
    fill_cap     = MaxFillOut;
    if (ar_gap == 0) begin
      cmds[0] = make_cmd(64'hF000_0000, 64'h0010, 2, 4000, Elem8);
      cmds[1] = make_cmd(64'hF100_0000, 64'h0010, 2, 4000, Elem8);
    end else begin
      cmds[0] = make_cmd(64'hF000_0000, 64'h4000, 1920, 3, Elem8);
      cmds[1] = make_cmd(64'hF100_0000, 64'h4000, 1920, 3, Elem8);
    end
    send_cmd(Fill, make_cmd(64'hF200_0000, 64'h0800, 2048, 64, Elem1));
    queue_fills(64'hF200_0000, (ar_gap == 0) ? 2500 : 600, 4);
    fork
      run_read(Rd0, cmds[0]);
      run_read(Rd1, cmds[1]);
      begin
        // Window from the first elements to the last bursts of a channel
        while (rd_first[0] < 0 || rd_first[1] < 0) begin
          @(posedge clk);
        end
        ar_window = 1;
        while (rd_expect[0].size() > 4 * ChannelBufBeats && rd_expect[1].size() > 4 * ChannelBufBeats) begin
          @(posedge clk);
        end
        ar_window = 0;
      end
    join
    $display("window: %0d free AR cycles, %0d without a channel request, %0d with a fill and a channel request, %0d fills taken",
             window_free, window_free_idle, window_contested, window_fills);
    $display("AR wait in free cycles: rd0 %0d, rd1 %0d, fill %0d; fill wait %0d cycles", ar_wait_max[0],
             ar_wait_max[1], ar_wait_max[2], fill_wait_cycles_max);
    if (fill_queue.size() == 0) begin
      $fatal(1, "fill: requests ran out before the channel traffic ended");
    end
    if (window_contested < 100) begin
      $fatal(1, "fill: only %0d free AR cycles of the window had a fill and a channel request", window_contested);
    end
    if (ar_gap != 0 && window_free_idle != 0) begin
      $fatal(1, "channels left %0d free AR cycles of the window without a request", window_free_idle);
    end
    if (ar_wait_max[2] > FillArWait) begin
      $fatal(1, "fill: waited %0d free AR cycles, bound %0d", ar_wait_max[2], FillArWait);
    end
    if (ar_gap == 0 && fill_wait_cycles_max > FillArWait) begin
      $fatal(1, "fill: waited %0d cycles with AR always ready, bound %0d", fill_wait_cycles_max,
             FillArWait);
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (ar_wait_max[ch] > ChannelArWait) begin
        $fatal(1, "rd%0d: waited %0d free AR cycles, bound %0d", ch, ar_wait_max[ch], ChannelArWait);
      end
    end
    wait_fills();
  endtask

  // Rows of one beat on both channels at a short latency with AR always
  // ready, so that every channel burst waits for a slot, then on R0 alone at
  // a longer latency, so that one channel holds every slot. The next burst
  // must take AR within SlotTurnCycles of the beat that frees its slot.
  task automatic test_slot_turn();
    real rate;
    set_traffic(8, 0, 0);
    slot_window = 1;
    fork
      run_read(Rd0, make_cmd(64'hF400_0000, 64'h0010, 2, 3000, Elem8));
      run_read(Rd1, make_cmd(64'hF500_0000, 64'h0010, 2, 3000, Elem8));
    join
    set_traffic(20, 0, 0);
    run_read(Rd0, make_cmd(64'hF600_0000, 64'h0010, 2, 1000, Elem8));
    slot_window = 0;
    $display("slot turn-around: %0d turns, at most %0d cycles", slot_turns, slot_turn_max);
    if (slot_turns < 500) begin
      $fatal(1, "only %0d bursts waited for a slot", slot_turns);
    end
    if (slot_turn_max > SlotTurnCycles) begin
      $fatal(1, "next burst took AR %0d cycles after the beat that freed its slot, bound %0d", slot_turn_max,
             SlotTurnCycles);
    end
    for (int ch = 0; ch < 2; ch++) begin
      rate = real'(rd_seen[ch]) / real'(rd_last[ch] - rd_first[ch] + 1);
      $display("rd%0d: %0d elements at %0.3f per clock", ch, rd_seen[ch], rate);
    end
  endtask

  // SLVERR on one fill burst, then stop and clean fills
  task automatic test_bus_error_fill();
    fill_req_t req;
    longint unsigned addr;
    set_traffic(30, 10, 10);
    send_cmd(Fill, make_cmd(64'hC000_0000, 64'h0800, 2048, 64, Elem1));
    queue_fills(64'hC000_0000, 12, 1);
    addr      = 64'hC000_0000 + 64'h800 * 40 + 64'h230;
    req.addr  = addr;
    req.beats = 3;
    fill_queue.push_back(req);
    queue_fills(64'hC000_0000, 12, 1);
    u_mem.r_err_addr  = addr;
    u_mem.r_err_resp  = 2'b10;
    u_mem.r_err_armed = 1;
    expect_error(DmaErrBus, addr);
    stop_and_drain();
    if (u_mem.r_err_armed) begin
      $fatal(1, "injected error never used");
    end
    send_cmd(Fill, make_cmd(64'hC000_0000, 64'h0800, 2048, 64, Elem1));
    queue_fills(64'hC000_0000, 40, 1);
    wait_fills();
  endtask

  // Cycle budget of each test, about four times its run, so that a hung
  // design stops within seconds of wall time
  function automatic longint unsigned cycle_budget(string name);
    case (name)
      "top_of_memory": return 2_000_000;
      "window_error", "bus_error_r_slv", "bus_error_r_dec", "bus_error_b_slv",
          "bus_error_b_dec", "bus_error_fill", "reset_mid":
      return 30_000;
      "sizes_1byte", "sizes_2byte", "sizes_4byte", "sizes_8byte", "fill_wait", "fill_wait_slow_ar":
      return 100_000;
      default: return 60_000;
    endcase
  endfunction

  task automatic run_test(string name);
    case (name)
      "sizes_1byte":           test_sizes(Elem1);
      "sizes_2byte":           test_sizes(Elem2);
      "sizes_4byte":           test_sizes(Elem4);
      "sizes_8byte":           test_sizes(Elem8);
      "later_pass_rate":       test_later_pass_rate();
      "rate_2byte":            test_rate_2byte();
      "all_channels":          test_all_channels(0);
      "all_with_fill":         test_all_channels(1);
      "first_pass_mix":        test_first_pass_mix();
      "first_pass_fill_flood": test_first_pass_fill_flood(0);
      "first_pass_slow_ar":    test_first_pass_fill_flood(90);
      "fill_wait":             test_fill_wait(0);
      "fill_wait_slow_ar":     test_fill_wait(95);
      "slot_turn":             test_slot_turn();
      "cross_4k":              test_cross_4k();
      "fill_mixed":            test_fill_mixed();
      "fill_outstanding":      test_fill_outstanding();
      "window_error":          test_window_error();
      "bus_error_r_slv":       test_bus_error("r", 2'b10);
      "bus_error_r_dec":       test_bus_error("r", 2'b11);
      "bus_error_b_slv":       test_bus_error("b", 2'b10);
      "bus_error_b_dec":       test_bus_error("b", 2'b11);
      "bus_error_fill":        test_bus_error_fill();
      "stop_mid":              test_stop_mid();
      "top_of_memory":         test_top_of_memory();
      "reset_mid":             test_reset_mid();
      default:                 $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string seed_name;
    int unsigned seed;

    for (int ch = 0; ch < NumCmd; ch++) begin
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
        $fatal(1, "rd%0d: %0d elements never delivered", ch, rd_expect[ch].size());
      end
    end
    if (fill_expect_data.size() != 0 || fill_queue.size() != 0) begin
      $fatal(1, "fill: %0d requests and %0d beats outstanding", fill_queue.size(), fill_expect_data.size());
    end
    $display("memory: %0d bytes read, %0d bytes written, %0d cycles", u_mem.rd_bytes, u_mem.wr_bytes, cycle);
    $display("TB PASS");
    $finish;
  end

endmodule
