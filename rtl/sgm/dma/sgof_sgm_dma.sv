// =============================================================================
// sgof_sgm_dma.sv : stereo engine AXI4 manager with 2-D channels
// =============================================================================

module sgof_sgm_dma
  import sgof_pkg::*;
#(
    parameter int unsigned RdBufBeats = 128,
    parameter int unsigned WrBufBeats = 32
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_dma_cmd_if.dma left_cmd,
    sgof_dma_cmd_if.dma right_cmd,
    sgof_dma_cmd_if.dma even_cmd,
    sgof_dma_cmd_if.dma odd_cmd,
    sgof_dma_ctl_if.dma ctl,
    sgof_stream_if.src  left_out,
    sgof_stream_if.src  right_out,
    sgof_wr_if.dst      even_in,
    sgof_wr_if.dst      odd_in,

    // AXI4 manager, write address
    output logic [AxiIdW-1:0] m_axi_awid_o,
    output logic [ AddrW-1:0] m_axi_awaddr_o,
    output logic [       7:0] m_axi_awlen_o,
    output logic [       2:0] m_axi_awsize_o,
    output logic [       1:0] m_axi_awburst_o,
    output logic              m_axi_awlock_o,
    output logic [       3:0] m_axi_awcache_o,
    output logic [       2:0] m_axi_awprot_o,
    output logic [       3:0] m_axi_awqos_o,
    output logic              m_axi_awvalid_o,
    input  logic              m_axi_awready_i,

    // AXI4 manager, write data
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,

    // AXI4 manager, write response
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,

    // AXI4 manager, read address
    output logic [AxiIdW-1:0] m_axi_arid_o,
    output logic [ AddrW-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    output logic              m_axi_arlock_o,
    output logic [       3:0] m_axi_arcache_o,
    output logic [       2:0] m_axi_arprot_o,
    output logic [       3:0] m_axi_arqos_o,
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,

    // AXI4 manager, read data
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  // Read channel index is its ARID (left 0, right 1)
  localparam int unsigned NumRead = 2;
  localparam int unsigned NumWrite = 2;
  localparam int unsigned LeftCh = 0;
  localparam int unsigned RightCh = 1;
  localparam int unsigned EvenCh = 0;
  localparam int unsigned OddCh = 1;

  localparam int unsigned BeatsW = $clog2(MaxBurst + 1);
  localparam int unsigned RdOutW = $clog2(MaxRdOut + 1);
  localparam int unsigned WrOutW = $clog2(MaxWrOut + 1);
  localparam int unsigned WrSelW = $clog2(NumWrite);
  localparam int unsigned NumWindow = NumRead + NumWrite;
  localparam int unsigned NumErr = NumWindow + NumRead + 1;
  localparam int unsigned NumCmd = NumRead + NumWrite;

  localparam logic [2:0] SizeBeat = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheMod = 4'b0011;

  // Port registers
  logic                              stop;
  logic [  NumCmd-1:0]               cmd_held;
  logic                              b_err_q;
  logic [   AddrW-1:0]               b_err_addr_q;

  // Read channels
  logic [ NumRead-1:0]               ar_req;
  logic                              rd_slot;
  logic [ NumRead-1:0]               ch_req;
  logic [ NumRead-1:0]               ar_grant_raw;
  logic [ NumRead-1:0]               ar_grant;
  logic [ NumRead-1:0][   AddrW-1:0] ar_req_addr;
  logic [ NumRead-1:0][  BeatsW-1:0] ar_req_beats;
  logic [ NumRead-1:0]               r_route;
  logic                              r_done;
  logic [ NumRead-1:0]               rd_win_err;
  logic [ NumRead-1:0][   AddrW-1:0] rd_win_addr;
  logic [ NumRead-1:0]               rd_bus_err;
  logic [ NumRead-1:0][   AddrW-1:0] rd_bus_addr;
  logic [ NumRead-1:0]               rd_busy;

  // Write channels
  logic [NumWrite-1:0]               aw_req;
  logic [NumWrite-1:0]               aw_grant_raw;
  logic [  WrSelW-1:0]               aw_grant_index;
  logic [NumWrite-1:0]               aw_grant;
  logic [NumWrite-1:0][   AddrW-1:0] aw_req_addr;
  logic [NumWrite-1:0][  BeatsW-1:0] aw_req_beats;
  logic [NumWrite-1:0]               aw_req_last;
  logic [NumWrite-1:0]               wr_beat_valid;
  logic [NumWrite-1:0]               wr_beat_ready;
  logic [NumWrite-1:0][AxiDataW-1:0] wr_beat_data;
  logic [NumWrite-1:0][AxiStrbW-1:0] wr_beat_strb;
  logic [NumWrite-1:0]               wr_b_valid;
  logic [NumWrite-1:0]               wr_win_err;
  logic [NumWrite-1:0][   AddrW-1:0] wr_win_addr;
  logic [NumWrite-1:0]               wr_busy;

  // Read address register
  logic                              ar_valid;
  logic [  AxiIdW-1:0]               ar_id;
  logic [   AddrW-1:0]               ar_addr;
  logic [         7:0]               ar_len;
  logic                              ar_load;
  logic [  RdOutW-1:0]               rd_out;

  // Read data register
  logic                              r_valid;
  logic [  AxiIdW-1:0]               r_id;
  logic [AxiDataW-1:0]               r_data;
  logic                              r_last;
  logic                              r_err;
  logic                              r_ready;

  // Write address register, W order and B order
  logic                              aw_valid;
  logic [   AddrW-1:0]               aw_addr;
  logic [         7:0]               aw_len;
  logic                              aw_load;
  logic [  WrOutW-1:0]               wr_out;
  logic [  WrSelW-1:0]               aw_sel;
  logic                              w_order_valid;
  logic [  WrSelW-1:0]               w_order_ch;
  logic [         7:0]               w_order_len;
  logic                              w_order_pop;
  logic                              b_order_valid;
  logic [  WrSelW-1:0]               b_order_ch;
  logic [   AddrW-1:0]               b_order_addr;
  logic                              b_order_last;
  logic                              b_fire;
  logic                              b_ready;

  // Write data register
  logic                              w_valid;
  logic [AxiDataW-1:0]               w_data;
  logic [AxiStrbW-1:0]               w_strb;
  logic                              w_last;
  logic [         7:0]               w_count;
  logic                              w_load;

  // Error report
  logic [  NumErr-1:0]               err_new;
  logic [  NumErr-1:0][   AddrW-1:0] err_new_addr;
  logic                              b_err;

  // ---------------------------------------------------------------------------
  // Stop and command registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stop <= 1'b0;
    end else begin
      stop <= ctl.stop;
    end
  end

  sgof_dma_cmd_if left_cmd_q ();
  sgof_dma_cmd_if right_cmd_q ();
  sgof_dma_cmd_if even_cmd_q ();
  sgof_dma_cmd_if odd_cmd_q ();

  sgof_dma_cmd_reg u_left_cmd (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .stop_i(stop),
      .port  (left_cmd),
      .chan  (left_cmd_q),
      .busy_o(cmd_held[0])
  );

  sgof_dma_cmd_reg u_right_cmd (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .stop_i(stop),
      .port  (right_cmd),
      .chan  (right_cmd_q),
      .busy_o(cmd_held[1])
  );

  sgof_dma_cmd_reg u_even_cmd (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .stop_i(stop),
      .port  (even_cmd),
      .chan  (even_cmd_q),
      .busy_o(cmd_held[2])
  );

  sgof_dma_cmd_reg u_odd_cmd (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .stop_i(stop),
      .port  (odd_cmd),
      .chan  (odd_cmd_q),
      .busy_o(cmd_held[3])
  );

  // ---------------------------------------------------------------------------
  // Read channels
  // ---------------------------------------------------------------------------
  sgof_dma_rd #(
      .BufBeats(RdBufBeats)
  ) u_left (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .stop_i    (stop),
      .cmd       (left_cmd_q),
      .out       (left_out),
      .ar_valid_o(ar_req[LeftCh]),
      .ar_grant_i(ar_grant[LeftCh]),
      .ar_addr_o (ar_req_addr[LeftCh]),
      .ar_beats_o(ar_req_beats[LeftCh]),
      .r_valid_i (r_route[LeftCh]),
      .r_data_i  (r_data),
      .r_last_i  (r_last),
      .r_err_i   (r_err),
      .win_err_o (rd_win_err[LeftCh]),
      .win_addr_o(rd_win_addr[LeftCh]),
      .bus_err_o (rd_bus_err[LeftCh]),
      .bus_addr_o(rd_bus_addr[LeftCh]),
      .busy_o    (rd_busy[LeftCh])
  );

  sgof_dma_rd #(
      .BufBeats(RdBufBeats)
  ) u_right (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .stop_i    (stop),
      .cmd       (right_cmd_q),
      .out       (right_out),
      .ar_valid_o(ar_req[RightCh]),
      .ar_grant_i(ar_grant[RightCh]),
      .ar_addr_o (ar_req_addr[RightCh]),
      .ar_beats_o(ar_req_beats[RightCh]),
      .r_valid_i (r_route[RightCh]),
      .r_data_i  (r_data),
      .r_last_i  (r_last),
      .r_err_i   (r_err),
      .win_err_o (rd_win_err[RightCh]),
      .win_addr_o(rd_win_addr[RightCh]),
      .bus_err_o (rd_bus_err[RightCh]),
      .bus_addr_o(rd_bus_addr[RightCh]),
      .busy_o    (rd_busy[RightCh])
  );

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  sgof_dma_wr #(
      .BeatBufBeats(WrBufBeats)
  ) u_even (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .stop_i    (stop),
      .cmd       (even_cmd_q),
      .in        (even_in),
      .aw_valid_o(aw_req[EvenCh]),
      .aw_grant_i(aw_grant[EvenCh]),
      .aw_addr_o (aw_req_addr[EvenCh]),
      .aw_beats_o(aw_req_beats[EvenCh]),
      .aw_last_o (aw_req_last[EvenCh]),
      .w_valid_o (wr_beat_valid[EvenCh]),
      .w_ready_i (wr_beat_ready[EvenCh]),
      .w_data_o  (wr_beat_data[EvenCh]),
      .w_strb_o  (wr_beat_strb[EvenCh]),
      .b_valid_i (wr_b_valid[EvenCh]),
      .b_last_i  (b_order_last),
      .win_err_o (wr_win_err[EvenCh]),
      .win_addr_o(wr_win_addr[EvenCh]),
      .busy_o    (wr_busy[EvenCh])
  );

  sgof_dma_wr #(
      .BeatBufBeats(WrBufBeats)
  ) u_odd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .stop_i    (stop),
      .cmd       (odd_cmd_q),
      .in        (odd_in),
      .aw_valid_o(aw_req[OddCh]),
      .aw_grant_i(aw_grant[OddCh]),
      .aw_addr_o (aw_req_addr[OddCh]),
      .aw_beats_o(aw_req_beats[OddCh]),
      .aw_last_o (aw_req_last[OddCh]),
      .w_valid_o (wr_beat_valid[OddCh]),
      .w_ready_i (wr_beat_ready[OddCh]),
      .w_data_o  (wr_beat_data[OddCh]),
      .w_strb_o  (wr_beat_strb[OddCh]),
      .b_valid_i (wr_b_valid[OddCh]),
      .b_last_i  (b_order_last),
      .win_err_o (wr_win_err[OddCh]),
      .win_addr_o(wr_win_addr[OddCh]),
      .busy_o    (wr_busy[OddCh])
  );

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  // The read channels share MaxRdOut bursts. A slot frees in the cycle its
  // last beat sits in the R register, so the next burst can be loaded then.
  assign rd_slot = (rd_out < RdOutW'(MaxRdOut)) || r_done;
  assign ch_req  = rd_slot ? ar_req : '0;
  assign ar_load = (!ar_valid || m_axi_arready_i) && (ch_req != '0) && !stop;

  sgof_dma_arb #(
      .Count(NumRead)
  ) u_ar_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ch_req),
      .take_i (ar_load),
      .grant_o(ar_grant_raw)
  );

  assign ar_grant = ar_load ? ar_grant_raw : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid <= 1'b0;
    end else if (ar_load) begin
      ar_valid <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      for (int ch = 0; ch < NumRead; ch++) begin
        if (ar_grant_raw[ch]) begin
          ar_id   <= AxiIdW'(ch);
          ar_addr <= ar_req_addr[ch];
          ar_len  <= 8'(ar_req_beats[ch] - BeatsW'(1));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_out <= '0;
    end else begin
      rd_out <= rd_out + RdOutW'(ar_load) - RdOutW'(r_done);
    end
  end

  assign m_axi_arid_o    = ar_id;
  assign m_axi_araddr_o  = ar_addr;
  assign m_axi_arlen_o   = ar_len;
  assign m_axi_arsize_o  = SizeBeat;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = CacheMod;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arqos_o   = 4'b0000;
  assign m_axi_arvalid_o = rst_ni && ar_valid;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // RREADY stays high out of reset. Every burst has its buffer space reserved
  // before it is issued, so read data is never refused.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_ready <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      r_ready <= 1'b1;
      r_valid <= m_axi_rvalid_i && m_axi_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && m_axi_rready_o) begin
      r_id   <= m_axi_rid_i;
      r_data <= m_axi_rdata_i;
      r_last <= m_axi_rlast_i;
      r_err  <= m_axi_rresp_i[1];
    end
  end

  assign m_axi_rready_o = rst_ni && r_ready;

  always_comb begin
    for (int ch = 0; ch < NumRead; ch++) begin
      r_route[ch] = r_valid && (r_id == AxiIdW'(ch));
    end
  end

  assign r_done  = r_last && (r_route != '0);

  // ---------------------------------------------------------------------------
  // Write address
  // ---------------------------------------------------------------------------
  assign aw_load = (!aw_valid || m_axi_awready_i) && (aw_req != '0) && (wr_out < WrOutW'(MaxWrOut)) && !stop;

  sgof_dma_arb #(
      .Count(NumWrite)
  ) u_aw_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (aw_req),
      .take_i (aw_load),
      .grant_o(aw_grant_raw)
  );

  assign aw_grant = aw_load ? aw_grant_raw : '0;

  always_comb begin
    aw_grant_index = '0;
    for (int ch = 0; ch < NumWrite; ch++) begin
      if (aw_grant_raw[ch]) begin
        aw_grant_index = WrSelW'(ch);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid <= 1'b0;
    end else if (aw_load) begin
      aw_valid <= 1'b1;
    end else if (m_axi_awready_i) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_sel  <= aw_grant_index;
      aw_addr <= aw_req_addr[aw_grant_index];
      aw_len  <= 8'(aw_req_beats[aw_grant_index] - BeatsW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_out <= '0;
    end else begin
      wr_out <= wr_out + WrOutW'(aw_load) - WrOutW'(b_fire);
    end
  end

  assign m_axi_awid_o    = WriteId;
  assign m_axi_awaddr_o  = aw_addr;
  assign m_axi_awlen_o   = aw_len;
  assign m_axi_awsize_o  = SizeBeat;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = CacheMod;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_awqos_o   = 4'b0000;
  assign m_axi_awvalid_o = rst_ni && aw_valid;

  // W order and B order
  sgof_fifo #(
      .Width(WrSelW + 8),
      .Depth(MaxWrOut)
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (),
      .in_data_i  ({aw_grant_index, 8'(aw_req_beats[aw_grant_index] - BeatsW'(1))}),
      .out_valid_o(w_order_valid),
      .out_ready_i(w_order_pop),
      .out_data_o ({w_order_ch, w_order_len}),
      .count_o    ()
  );

  sgof_fifo #(
      .Width(WrSelW + AddrW + 1),
      .Depth(MaxWrOut)
  ) u_b_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (),
      .in_data_i  ({aw_grant_index, aw_req_last[aw_grant_index], aw_req_addr[aw_grant_index]}),
      .out_valid_o(b_order_valid),
      .out_ready_i(b_fire),
      .out_data_o ({b_order_ch, b_order_last, b_order_addr}),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  assign w_load      = w_order_valid && wr_beat_valid[w_order_ch] && (!w_valid || m_axi_wready_i);
  assign w_order_pop = w_load && (w_count == w_order_len);

  always_comb begin
    for (int ch = 0; ch < NumWrite; ch++) begin
      wr_beat_ready[ch] = w_load && (w_order_ch == WrSelW'(ch));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid <= 1'b0;
      w_count <= '0;
    end else begin
      if (w_load) begin
        w_valid <= 1'b1;
        w_count <= w_order_pop ? '0 : w_count + 8'd1;
      end else if (m_axi_wready_i) begin
        w_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data <= wr_beat_data[w_order_ch];
      w_strb <= wr_beat_strb[w_order_ch];
      w_last <= w_order_pop;
    end
  end

  assign m_axi_wdata_o  = w_data;
  assign m_axi_wstrb_o  = w_strb;
  assign m_axi_wlast_o  = w_last;
  assign m_axi_wvalid_o = rst_ni && w_valid;

  // ---------------------------------------------------------------------------
  // Write response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_ready <= 1'b0;
    end else begin
      b_ready <= 1'b1;
    end
  end

  assign m_axi_bready_o = rst_ni && b_ready;
  assign b_fire         = m_axi_bvalid_i && m_axi_bready_o && b_order_valid;
  assign b_err          = b_fire && m_axi_bresp_i[1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_err_q <= 1'b0;
    end else begin
      b_err_q <= b_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_err) begin
      b_err_addr_q <= b_order_addr;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NumWrite; ch++) begin
      wr_b_valid[ch] = b_fire && (b_order_ch == WrSelW'(ch));
    end
  end

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------
  // Window slots of the reads and writes, then bus slots of the reads and of
  // B. A read bus error comes straight from the R register, so both kinds of
  // bus error reach the sequencer two cycles after their response.
  assign err_new      = {b_err_q, rd_bus_err, wr_win_err, rd_win_err};
  assign err_new_addr = {b_err_addr_q, rd_bus_addr, wr_win_addr, rd_win_addr};

  sgof_dma_err #(
      .NumWindow(NumWindow),
      .NumErr   (NumErr)
  ) u_err (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .new_i     (err_new),
      .new_addr_i(err_new_addr),
      .valid_o   (ctl.err_valid),
      .kind_o    (ctl.err_kind),
      .addr_o    (ctl.err_addr)
  );

  // Every write uses one ID, and only the upper response bit marks an error
  logic unused_response;
  assign unused_response = ^{m_axi_bid_i, m_axi_bresp_i[0], m_axi_rresp_i[0]};

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // Registered, so idle lags the channels by a cycle. A burst loaded in the
  // first stop cycle comes from a channel that is busy then, so idle is low
  // for it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctl.idle <= 1'b1;
    end else begin
      ctl.idle <= (rd_busy == '0) && (wr_busy == '0) && (rd_out == '0) && (wr_out == '0)
          && (cmd_held == '0) && !ar_valid && !aw_valid && !w_valid && !w_order_valid && !r_valid;
    end
  end

endmodule
