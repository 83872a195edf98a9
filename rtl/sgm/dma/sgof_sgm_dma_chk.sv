// =============================================================================
// sgof_sgm_dma_chk.sv : AXI and routing assertions of the stereo DMA
// =============================================================================

module sgof_sgm_dma_chk
  import sgof_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic ctl_stop,
    input logic stop,
    input logic idle,
    input logic err_valid,
    input dma_err_e err_kind,

    // Commands as the channels take them: left, right, even, odd
    input logic     [3:0] cmd_fire,
    input dma_cmd_t       left_cmd,
    input dma_cmd_t       right_cmd,
    input dma_cmd_t       even_cmd,
    input dma_cmd_t       odd_cmd,

    // Element streams
    input logic [1:0]            rd_valid,
    input logic [1:0]            rd_ready,
    input logic [1:0][ElemW+1:0] rd_payload,
    input logic [1:0]            wr_valid,
    input logic [1:0]            wr_ready,

    // Glue
    input logic                aw_load,
    input logic                aw_load_channel,
    input logic [         4:0] aw_load_beats,
    input logic                aw_channel,
    input logic [         1:0] r_route,
    input logic [AxiDataW-1:0] r_data,
    input logic [         1:0] w_take,
    input logic [         1:0] b_route,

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
    input logic [AxiDataW-1:0] m_axi_rdata_i,
    input logic                m_axi_rlast_i,
    input logic                m_axi_rvalid_i,
    input logic                m_axi_rready_o
);

  localparam int unsigned NumCmd = 4;
  localparam int unsigned NumRead = 2;

  typedef struct {
    int unsigned channel;
    int unsigned beats;
  } order_t;

  logic                       ar_fire;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       r_fire;
  logic                       r_last_fire;
  logic                       b_fire;
  logic                       ar_new;
  logic                       aw_new;
  logic                       ar_waiting;
  logic                       aw_waiting;
  logic                       stop_before;
  logic                       stop_before2;
  logic        [         1:0] since_reset_q;
  logic                       r_fire_q;
  logic                       r_id_q;
  logic        [AxiDataW-1:0] r_data_q;
  logic        [     AddrW:0] ar_end;
  logic        [     AddrW:0] aw_end;
  logic        [        12:0] ar_page_end;
  logic        [        12:0] aw_page_end;

  dma_cmd_t                   cmds            [ NumCmd];
  logic        [   AddrW-1:0] win_lo          [ NumCmd];
  logic        [     AddrW:0] win_hi          [ NumCmd];
  logic        [     AddrW:0] row_start       [ NumCmd];
  logic        [     AddrW:0] row_span        [ NumCmd];
  logic        [   AddrW-1:0] row_stride      [ NumCmd];

  int unsigned                rd_count;
  int unsigned                rd_count_id     [NumRead];
  int unsigned                wr_count;
  int unsigned                w_beats;
  int unsigned                aw_lens         [      $];
  int unsigned                w_lens          [      $];
  logic                       wlast_wrong;
  order_t                     w_order         [      $];
  int unsigned                w_order_beats;
  logic                       w_channel_wrong;
  int unsigned                b_order         [      $];
  logic                       b_channel_wrong;

  assign ar_fire     = m_axi_arvalid_o && m_axi_arready_i;
  assign aw_fire     = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire      = m_axi_wvalid_o && m_axi_wready_i;
  assign r_fire      = m_axi_rvalid_i && m_axi_rready_o;
  assign r_last_fire = r_fire && m_axi_rlast_i;
  assign b_fire      = m_axi_bvalid_i && m_axi_bready_o;
  assign ar_end      = {1'b0, m_axi_araddr_o} + (AddrW + 1)'({m_axi_arlen_o, 4'b0000}) + 33'd16;
  assign aw_end      = {1'b0, m_axi_awaddr_o} + (AddrW + 1)'({m_axi_awlen_o, 4'b0000}) + 33'd16;
  assign ar_page_end = 13'(m_axi_araddr_o[11:0]) + 13'({m_axi_arlen_o, 4'b0000}) + 13'd16;
  assign aw_page_end = 13'(m_axi_awaddr_o[11:0]) + 13'({m_axi_awlen_o, 4'b0000}) + 13'd16;

  assign cmds[0]     = left_cmd;
  assign cmds[1]     = right_cmd;
  assign cmds[2]     = even_cmd;
  assign cmds[3]     = odd_cmd;

  // ---------------------------------------------------------------------------
  // Reference counts and orders
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_count        <= 0;
      rd_count_id     <= '{0, 0};
      wr_count        <= 0;
      w_beats         <= 0;
      wlast_wrong     <= 1'b0;
      w_order_beats   <= 0;
      w_channel_wrong <= 1'b0;
      b_channel_wrong <= 1'b0;
      aw_lens.delete();
      w_lens.delete();
      w_order.delete();
      b_order.delete();
    end else begin
      rd_count <= rd_count + 32'(ar_fire) - 32'(r_last_fire);
      wr_count <= wr_count + 32'(aw_fire) - 32'(b_fire);
      for (int id = 0; id < NumRead; id++) begin
        rd_count_id[id] <= rd_count_id[id] + 32'(ar_fire && (m_axi_arid_o == AxiIdW'(id)))
            - 32'(r_last_fire && (m_axi_rid_i == AxiIdW'(id)));
      end

      // WLAST against AWLEN
      if (aw_fire) begin
        aw_lens.push_back(32'(m_axi_awlen_o) + 1);
        b_order.push_back(32'(aw_channel));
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

      // W beats taken from the channels in the order of their bursts
      if (aw_load) begin
        order_t entry;
        entry.channel = 32'(aw_load_channel);
        entry.beats   = 32'(aw_load_beats);
        w_order.push_back(entry);
      end
      if (w_take != '0) begin
        if (w_order.size() == 0 || !$onehot(w_take) || !w_take[w_order[0].channel]) begin
          w_channel_wrong <= 1'b1;
        end else if (w_order_beats + 1 == w_order[0].beats) begin
          void'(w_order.pop_front());
          w_order_beats <= 0;
        end else begin
          w_order_beats <= w_order_beats + 1;
        end
      end

      // B routed to the channel of the oldest burst on AW
      if (b_route != '0) begin
        if (b_order.size() == 0 || !$onehot(b_route) || !b_route[b_order[0]]) begin
          b_channel_wrong <= 1'b1;
        end else begin
          void'(b_order.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rows and windows
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NumCmd; c++) begin : g_track
    logic fire;
    logic [AddrW:0] burst_end;
    logic [AddrW-1:0] burst_addr;
    logic [15:0] row_bytes;
    logic [15:0] row_rounded;

    assign row_bytes   = {4'b0, cmds[c].row_len} << cmds[c].esize;
    assign row_rounded = (row_bytes + 16'd15) & 16'hFFF0;

    if (c < NumRead) begin : g_rd
      assign fire       = ar_fire && (m_axi_arid_o == AxiIdW'(c));
      assign burst_end  = ar_end;
      assign burst_addr = m_axi_araddr_o;
    end else begin : g_wr
      assign fire       = aw_fire && (aw_channel == 1'(c - NumRead));
      assign burst_end  = aw_end;
      assign burst_addr = m_axi_awaddr_o;
    end

    always_ff @(posedge clk_i) begin
      if (cmd_fire[c]) begin
        win_lo[c]     <= cmds[c].win_lo;
        win_hi[c]     <= cmds[c].win_hi;
        row_start[c]  <= {1'b0, cmds[c].base};
        row_span[c]   <= (AddrW + 1)'(row_rounded);
        row_stride[c] <= cmds[c].stride;
      end else if (fire && (burst_end == row_start[c] + row_span[c])) begin
        row_start[c] <= row_start[c] + (AddrW + 1)'(row_stride[c]);
      end
    end

    a_row_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fire |-> ({1'b0, burst_addr} >= row_start[c]) && (burst_end <= row_start[c] + row_span[c]));

    a_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fire |-> (burst_addr >= win_lo[c]) && (burst_end <= win_hi[c]));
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

  for (genvar ch = 0; ch < NumRead; ch++) begin : g_stream
    // The registered stop drops the element on offer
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
      && m_axi_arid_o < AxiIdW'(NumRead));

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count <= MaxRdOut);

  a_wr_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count <= MaxWrOut);

  a_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count != 0 |-> m_axi_rready_o);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> rd_count != 0);

  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> m_axi_rid_i < AxiIdW'(NumRead));

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid_i |-> wr_count != 0);

  // ---------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    r_fire_q <= r_fire;
    r_id_q   <= m_axi_rid_i[0];
    r_data_q <= m_axi_rdata_i;
  end

  // Delayed copies reach one or two cycles back, so the checks that read them
  // wait that long after a reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 2'd2) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  a_r_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q != '0 |->
      r_route == (r_fire_q ? 2'b01 << r_id_q : 2'b00) && (!r_fire_q || r_data == r_data_q));

  for (genvar ch = 0; ch < NumRead; ch++) begin : g_r_owner
    a_r_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        m_axi_rvalid_i && m_axi_rid_i == AxiIdW'(ch) |-> rd_count_id[ch] != 0);
  end

  a_w_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_channel_wrong);

  a_b_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_channel_wrong);

  a_b_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> b_route != '0);

  // ---------------------------------------------------------------------------
  // Stop, errors, idle and reset
  // ---------------------------------------------------------------------------
  // The stop port is registered, so a burst loaded in the first stop cycle
  // shows a new VALID in the second, and none may appear after that
  always_ff @(posedge clk_i) begin
    ar_waiting   <= m_axi_arvalid_o && !m_axi_arready_i;
    aw_waiting   <= m_axi_awvalid_o && !m_axi_awready_i;
    stop_before  <= ctl_stop;
    stop_before2 <= stop_before;
  end

  assign ar_new = m_axi_arvalid_o && !ar_waiting;
  assign aw_new = m_axi_awvalid_o && !aw_waiting;

  a_stop_no_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q == 2'd2 && ctl_stop && stop_before && stop_before2 |-> !ar_new && !aw_new);

  a_err_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid |-> err_kind != DmaErrNone);

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_valid & ~wr_ready) == '0);

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> rd_count == 0 && wr_count == 0 && !m_axi_arvalid_o && !m_axi_awvalid_o
      && !m_axi_wvalid_o && w_beats == 0 && rd_valid == '0);

  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_rready_o
      && !m_axi_bready_o);

endmodule

bind sgof_sgm_dma sgof_sgm_dma_chk u_sgof_sgm_dma_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctl_stop(ctl.stop),
    .stop(stop),
    .idle(ctl.idle),
    .err_valid(ctl.err_valid),
    .err_kind(ctl.err_kind),
    .cmd_fire({
      odd_cmd_q.valid && odd_cmd_q.ready,
      even_cmd_q.valid && even_cmd_q.ready,
      right_cmd_q.valid && right_cmd_q.ready,
      left_cmd_q.valid && left_cmd_q.ready
    }),
    .left_cmd(left_cmd_q.cmd),
    .right_cmd(right_cmd_q.cmd),
    .even_cmd(even_cmd_q.cmd),
    .odd_cmd(odd_cmd_q.cmd),
    .rd_valid({right_out.valid, left_out.valid}),
    .rd_ready({right_out.ready, left_out.ready}),
    .rd_payload({
      {right_out.eof, right_out.eol, right_out.data}, {left_out.eof, left_out.eol, left_out.data}
    }),
    .wr_valid({odd_in.valid, even_in.valid}),
    .wr_ready({odd_in.ready, even_in.ready}),
    .aw_load(aw_load),
    .aw_load_channel(aw_grant_index),
    .aw_load_beats(aw_req_beats[aw_grant_index]),
    .aw_channel(aw_sel),
    .r_route(r_route),
    .r_data(r_data),
    .w_take(wr_beat_ready & wr_beat_valid),
    .b_route(wr_b_valid),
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
    .m_axi_rdata_i(m_axi_rdata_i),
    .m_axi_rlast_i(m_axi_rlast_i),
    .m_axi_rvalid_i(m_axi_rvalid_i),
    .m_axi_rready_o(m_axi_rready_o)
);
