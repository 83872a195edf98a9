// =============================================================================
// sgof_dma_chk.sv : AXI and channel assertions of the DMA
// =============================================================================

module sgof_dma_chk
  import sgof_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic stop,
    input logic idle,

    // Commands, in the order rd0, rd1, wr0, wr1, wr2, fill
    input logic     [5:0] cmd_fire,
    input dma_cmd_t       rd0_cmd,
    input dma_cmd_t       rd1_cmd,
    input dma_cmd_t       wr0_cmd,
    input dma_cmd_t       wr1_cmd,
    input dma_cmd_t       wr2_cmd,
    input dma_cmd_t       fill_cmd,

    // Element streams
    input logic [1:0]            rd_valid,
    input logic [1:0]            rd_ready,
    input logic [1:0][ElemW+1:0] rd_payload,
    input logic [2:0]            wr_valid,
    input logic [2:0]            wr_ready,

    // Fill port handshakes
    input logic fill_req_valid,
    input logic fill_req_ready,
    input logic fill_rsp_valid,
    input logic fill_rsp_ready,
    input logic fill_rsp_last,

    // Channel held by the AW register
    input logic [1:0] aw_channel,

    // Burst entry RAM of the fill port
    input logic fill_r_valid,
    input logic fill_entry_re,
    input logic fill_entry_stored,
    input logic fill_head_loaded,

    // AR arbiter: R0, R1 and the fill port
    input logic       ar_free,
    input logic [2:0] ar_request,
    input logic [2:0] ar_granted,

    input logic [  AxiIdW-1:0] m_axi_awid_o,
    input logic [   AddrW-1:0] m_axi_awaddr_o,
    input logic [         7:0] m_axi_awlen_o,
    input logic [         2:0] m_axi_awsize_o,
    input logic [         1:0] m_axi_awburst_o,
    input logic                m_axi_awlock_o,
    input logic [         3:0] m_axi_awcache_o,
    input logic [         2:0] m_axi_awprot_o,
    input logic [         3:0] m_axi_awqos_o,
    input logic                m_axi_awvalid_o,
    input logic                m_axi_awready_i,
    input logic [AxiDataW-1:0] m_axi_wdata_o,
    input logic [AxiStrbW-1:0] m_axi_wstrb_o,
    input logic                m_axi_wlast_o,
    input logic                m_axi_wvalid_o,
    input logic                m_axi_wready_i,
    input logic                m_axi_bvalid_i,
    input logic                m_axi_bready_o,
    input logic [  AxiIdW-1:0] m_axi_arid_o,
    input logic [   AddrW-1:0] m_axi_araddr_o,
    input logic [         7:0] m_axi_arlen_o,
    input logic [         2:0] m_axi_arsize_o,
    input logic [         1:0] m_axi_arburst_o,
    input logic                m_axi_arlock_o,
    input logic [         3:0] m_axi_arcache_o,
    input logic [         2:0] m_axi_arprot_o,
    input logic [         3:0] m_axi_arqos_o,
    input logic                m_axi_arvalid_o,
    input logic                m_axi_arready_i,
    input logic [  AxiIdW-1:0] m_axi_rid_i,
    input logic                m_axi_rlast_i,
    input logic                m_axi_rvalid_i,
    input logic                m_axi_rready_o
);

  localparam int unsigned NumCmd = 6;
  localparam int unsigned FillCmd = 5;
  localparam int unsigned FillArWait = 1;
  localparam int unsigned ChannelArWait = 3;

  logic                    ar_fire;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    r_last_fire;
  logic                    ar_fill;
  logic                    r_last_fill;
  logic                    b_fire;
  logic        [  AddrW:0] ar_end;
  logic        [  AddrW:0] aw_end;
  logic        [     12:0] ar_page_end;
  logic        [     12:0] aw_page_end;

  dma_cmd_t                cmds          [NumCmd];
  logic        [AddrW-1:0] win_lo        [NumCmd];
  logic        [  AddrW:0] win_hi        [NumCmd];
  logic        [  AddrW:0] row_start     [NumCmd];
  logic        [  AddrW:0] row_span      [NumCmd];
  logic        [AddrW-1:0] row_stride    [NumCmd];

  int unsigned             rd_count;
  int unsigned             fill_count;
  int unsigned             fill_requests;
  int unsigned             wr_count;
  int unsigned             ar_wait       [     3];
  int unsigned             w_beats;
  int unsigned             aw_lens       [     $];
  int unsigned             w_lens        [     $];
  logic                    wlast_wrong;

  assign ar_fire     = m_axi_arvalid_o && m_axi_arready_i;
  assign aw_fire     = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire      = m_axi_wvalid_o && m_axi_wready_i;
  assign r_last_fire = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign ar_fill     = ar_fire && (m_axi_arid_o == FillArId);
  assign r_last_fill = r_last_fire && (m_axi_rid_i == FillArId);
  assign b_fire      = m_axi_bvalid_i && m_axi_bready_o;
  assign ar_end      = {1'b0, m_axi_araddr_o} + (AddrW + 1)'({m_axi_arlen_o, 4'b0000}) + 33'd16;
  assign aw_end      = {1'b0, m_axi_awaddr_o} + (AddrW + 1)'({m_axi_awlen_o, 4'b0000}) + 33'd16;
  assign ar_page_end = 13'(m_axi_araddr_o[11:0]) + 13'({m_axi_arlen_o, 4'b0000}) + 13'd16;
  assign aw_page_end = 13'(m_axi_awaddr_o[11:0]) + 13'({m_axi_awlen_o, 4'b0000}) + 13'd16;

  assign cmds[0]     = rd0_cmd;
  assign cmds[1]     = rd1_cmd;
  assign cmds[2]     = wr0_cmd;
  assign cmds[3]     = wr1_cmd;
  assign cmds[4]     = wr2_cmd;
  assign cmds[5]     = fill_cmd;

  // ---------------------------------------------------------------------------
  // Reference counts and per-command row tracking
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_count    <= 0;
      fill_count  <= 0;
      wr_count    <= 0;
      w_beats     <= 0;
      wlast_wrong <= 1'b0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      rd_count   <= rd_count + 32'(ar_fire) - 32'(r_last_fire);
      fill_count <= fill_count + 32'(ar_fill) - 32'(r_last_fill);
      wr_count   <= wr_count + 32'(aw_fire) - 32'(b_fire);

      if (aw_fire) begin
        aw_lens.push_back(32'(m_axi_awlen_o) + 1);
      end
      if (w_fire) begin
        if (m_axi_wlast_o) begin
          w_lens.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0]) begin
          wlast_wrong <= 1'b1;
        end
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

  for (genvar c = 0; c < NumCmd; c++) begin : g_track
    logic fire;
    logic [AddrW:0] span;
    logic [AddrW:0] burst_end;

    logic [15:0] row_bytes;
    logic [15:0] row_rounded;

    assign row_bytes = {4'b0, cmds[c].row_len} << cmds[c].esize;
    assign row_rounded = (row_bytes + 16'd15) & 16'hFFF0;
    assign span = (AddrW + 1)'(row_rounded);

    if (c < 2) begin : g_rd
      assign fire      = ar_fire && (m_axi_arid_o == AxiIdW'(c));
      assign burst_end = ar_end;
    end else if (c < FillCmd) begin : g_wr
      assign fire      = aw_fire && (aw_channel == 2'(c - 2));
      assign burst_end = aw_end;
    end else begin : g_fill
      assign fire      = ar_fire && (m_axi_arid_o == FillArId);
      assign burst_end = ar_end;
    end

    always_ff @(posedge clk_i) begin
      if (cmd_fire[c]) begin
        win_lo[c]     <= cmds[c].win_lo;
        win_hi[c]     <= cmds[c].win_hi;
        row_start[c]  <= {1'b0, cmds[c].base};
        row_span[c]   <= span;
        row_stride[c] <= cmds[c].stride;
      end else if (fire && (burst_end == row_start[c] + row_span[c])) begin
        row_start[c] <= row_start[c] + (AddrW + 1)'(row_stride[c]);
      end
    end

    if (c < FillCmd) begin : g_row
      a_row_end :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          fire |-> ({1'b0, (c < 2) ? m_axi_araddr_o : m_axi_awaddr_o} >= row_start[c])
                   && (burst_end <= row_start[c] + row_span[c]));
    end

    a_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fire |-> (((c < 2) || (c == FillCmd) ? m_axi_araddr_o : m_axi_awaddr_o) >= win_lo[c])
                 && (burst_end <= win_hi[c]));
  end

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable(
      {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}
  ));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o
      && $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));

  for (genvar ch = 0; ch < 2; ch++) begin : g_stream
    // A stop drops the element on offer
    a_stream_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || stop)
        rd_valid[ch] && !rd_ready[ch] |=> rd_valid[ch] && $stable(
        rd_payload[ch]
    ));
  end

  // ---------------------------------------------------------------------------
  // Burst shape
  // ---------------------------------------------------------------------------
  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |-> m_axi_arsize_o == 3'd4 && m_axi_arburst_o == 2'b01
      && m_axi_arcache_o == 4'b0011 && !m_axi_arlock_o && m_axi_arprot_o == '0
      && m_axi_arqos_o == '0 && m_axi_arlen_o < 8'(MaxBurst) && m_axi_araddr_o[3:0] == '0
      && m_axi_arid_o <= FillArId);

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> m_axi_awsize_o == 3'd4 && m_axi_awburst_o == 2'b01
      && m_axi_awcache_o == 4'b0011 && !m_axi_awlock_o && m_axi_awprot_o == '0
      && m_axi_awqos_o == '0 && m_axi_awlen_o < 8'(MaxBurst) && m_axi_awaddr_o[3:0] == '0
      && m_axi_awid_o == WriteId);

  a_ar_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |-> ar_page_end <= 13'h1000);

  a_aw_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |-> aw_page_end <= 13'h1000);

  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wlast_wrong && w_beats < MaxBurst);

  // ---------------------------------------------------------------------------
  // Outstanding bursts
  // ---------------------------------------------------------------------------
  a_rd_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count - fill_count <= MaxRdOut);

  a_fill_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_count <= MaxFillOut);

  a_wr_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count <= MaxWrOut);

  a_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count != 0 |-> m_axi_rready_o);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> rd_count != 0);

  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> m_axi_rid_i <= FillArId);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid_i |-> wr_count != 0);

  // ---------------------------------------------------------------------------
  // AR wait
  // ---------------------------------------------------------------------------
  // Free AR cycles that a request has waited through, counted while it stays
  // raised. A channel request counts only once MaxRdOut admits it.
  for (genvar src = 0; src < 3; src++) begin : g_ar_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !ar_request[src] || ar_granted[src]) begin
        ar_wait[src] <= 0;
      end else if (ar_free) begin
        ar_wait[src] <= ar_wait[src] + 1;
      end
    end

    a_ar_grant_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ar_granted[src] |-> ar_free && ar_request[src]);
  end

  a_ar_wait_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_wait[2] <= FillArWait);

  a_ar_wait_rd0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_wait[0] <= ChannelArWait);

  a_ar_wait_rd1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_wait[1] <= ChannelArWait);

  // ---------------------------------------------------------------------------
  // Fill responses
  // ---------------------------------------------------------------------------
  // Fill beats are not buffered, so the cache must hold rsp_ready high from
  // the acceptance of a request to its last beat. A stop drops every request.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      fill_requests <= 0;
    end else begin
      fill_requests <= fill_requests + 32'(fill_req_valid && fill_req_ready)
          - 32'(fill_rsp_valid && fill_rsp_ready && fill_rsp_last);
    end
  end

  a_fill_rsp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stop) fill_requests != 0 |-> fill_rsp_ready);

  a_fill_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || stop)
      fill_rsp_valid |-> fill_requests != 0 && fill_rsp_ready);

  // Every fill beat finds the entry of its burst at the RAM output
  a_fill_head_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_r_valid |-> fill_head_loaded);

  a_fill_entry_re :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_entry_re |-> fill_entry_stored);

  // ---------------------------------------------------------------------------
  // Write element buffers
  // ---------------------------------------------------------------------------
  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_valid & ~wr_ready) == '0);

  // ---------------------------------------------------------------------------
  // Idle and reset
  // ---------------------------------------------------------------------------
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> rd_count == 0 && wr_count == 0 && !m_axi_arvalid_o && !m_axi_awvalid_o
      && !m_axi_wvalid_o);

  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_rready_o
      && !m_axi_bready_o);

endmodule

bind sgof_dma sgof_dma_chk u_sgof_dma_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .stop(stop),
    .idle(ctl.idle),
    .cmd_fire({
      fill_cmd_q.valid && fill_cmd_q.ready,
      wr2_cmd_q.valid && wr2_cmd_q.ready,
      wr1_cmd_q.valid && wr1_cmd_q.ready,
      wr0_cmd_q.valid && wr0_cmd_q.ready,
      rd1_cmd_q.valid && rd1_cmd_q.ready,
      rd0_cmd_q.valid && rd0_cmd_q.ready
    }),
    .rd0_cmd(rd0_cmd_q.cmd),
    .rd1_cmd(rd1_cmd_q.cmd),
    .wr0_cmd(wr0_cmd_q.cmd),
    .wr1_cmd(wr1_cmd_q.cmd),
    .wr2_cmd(wr2_cmd_q.cmd),
    .fill_cmd(fill_cmd_q.cmd),
    .rd_valid({rd1.valid, rd0.valid}),
    .rd_ready({rd1.ready, rd0.ready}),
    .rd_payload({{rd1.eof, rd1.eol, rd1.data}, {rd0.eof, rd0.eol, rd0.data}}),
    .wr_valid({wr2.valid, wr1.valid, wr0.valid}),
    .wr_ready({wr2.ready, wr1.ready, wr0.ready}),
    .fill_req_valid(fill.req_valid),
    .fill_req_ready(fill.req_ready),
    .fill_rsp_valid(fill.rsp_valid),
    .fill_rsp_ready(fill.rsp_ready),
    .fill_rsp_last(fill.rsp_last),
    .aw_channel(aw_sel),
    .fill_r_valid(r_route[FillSrc]),
    .fill_entry_re(u_fill.u_inflight.re_i),
    .fill_entry_stored(u_fill.entries_stored != '0),
    .fill_head_loaded(u_fill.head_loaded),
    .ar_free((!ar_valid || m_axi_arready_i) && !stop),
    .ar_request({ar_req[FillSrc], ch_req}),
    .ar_granted(ar_grant),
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
    .m_axi_rlast_i(m_axi_rlast_i),
    .m_axi_rvalid_i(m_axi_rvalid_i),
    .m_axi_rready_o(m_axi_rready_o)
);
