// =============================================================================
// sgof_dma_fill.sv : line-fill port with window check
// =============================================================================

// A request that crosses a 4 KB boundary is split into two bursts, and only
// the second one marks rsp_last.
//
// Beats are passed to the cache one clock after they arrive, with no buffer
// and no backpressure. The cache reserves the destination of every request
// before it sends it and holds rsp_ready high while any request is
// outstanding, and the DMA checker asserts that rule.
module sgof_dma_fill
  import sgof_pkg::*;
#(
    localparam int unsigned BeatsW = $clog2(MaxBurst + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,

    sgof_dma_cmd_if.dma cmd,
    sgof_fill_if.dma    fill,

    // Burst request
    output logic              ar_valid_o,
    input  logic              ar_grant_i,
    output logic [ AddrW-1:0] ar_addr_o,
    output logic [BeatsW-1:0] ar_beats_o,

    // Read data of this ID
    input logic                r_valid_i,
    input logic [AxiDataW-1:0] r_data_i,
    input logic                r_last_i,
    input logic                r_err_i,

    // Errors
    output logic             win_err_o,
    output logic [AddrW-1:0] win_addr_o,
    output logic             bus_err_o,
    output logic [AddrW-1:0] bus_addr_o,

    output logic busy_o
);

  localparam int unsigned OutW = $clog2(MaxFillOut + 1);
  localparam int unsigned PtrW = $clog2(MaxFillOut);
  localparam int unsigned ReqW = AddrW + 3;

  logic                win_set;
  logic [   AddrW-1:0] win_lo;
  logic [     AddrW:0] win_hi;
  logic                discard;
  logic                discard_done;
  logic                flush;
  logic                blocked;
  logic                busy;

  // Requests
  logic                req_valid;
  logic                req_pop;
  logic [   AddrW-1:0] req_addr;
  logic [         2:0] req_beats;
  logic                crosses;
  logic [         2:0] first_beats;
  logic                second_pending;
  logic [   AddrW-1:0] second_addr;
  logic [         2:0] second_beats;

  // Split stage and check stage
  logic                split_valid;
  logic [   AddrW-1:0] split_addr;
  logic [     AddrW:0] split_end;
  logic [         2:0] split_beats;
  logic                split_ends_req;
  logic                split_free;
  logic                check_valid;
  logic [   AddrW-1:0] check_addr;
  logic [         2:0] check_beats;
  logic                check_ends_req;
  logic                check_inside;
  logic                check_load;
  logic                check_fail;

  // Outstanding bursts
  logic [    OutW-1:0] outstanding;
  logic                burst_err_seen;
  logic [   AddrW-1:0] inflight_addr;
  logic                inflight_ends_req;
  logic [    PtrW-1:0] inflight_wr_ptr;
  logic [    PtrW-1:0] inflight_rd_ptr;
  logic [    PtrW-1:0] head_ptr;
  logic                inflight_pop;
  logic                head_read;
  logic                head_loaded;
  logic                entry_write;
  logic [     AddrW:0] entry_data;
  logic [    OutW-1:0] entries_stored;

  // Response register
  logic                rsp_valid;
  logic [AxiDataW-1:0] rsp_data;
  logic                rsp_last;
  logic                unused_rsp_ready;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  assign cmd.ready = !busy && !stop_i;
  assign cmd.done  = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i) begin
      win_set <= 1'b0;
    end else if (cmd.valid && cmd.ready) begin
      win_set <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd.valid && cmd.ready) begin
      win_lo <= cmd.cmd.win_lo;
      win_hi <= cmd.cmd.win_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Stop and discard
  // ---------------------------------------------------------------------------
  assign flush        = stop_i || discard;
  assign discard_done = discard && (outstanding == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      discard <= 1'b0;
      blocked <= 1'b0;
    end else begin
      if (stop_i && busy) begin
        discard <= 1'b1;
      end
      if (check_fail) begin
        blocked <= 1'b1;
      end
      if (discard_done || (stop_i && !busy)) begin
        discard <= 1'b0;
        blocked <= 1'b0;
      end
    end
  end

  assign busy = discard || req_valid || second_pending || split_valid || check_valid
      || (outstanding != '0) || rsp_valid;
  assign busy_o = busy;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  // Two entries with a registered ready. The ready falls in the cycle after
  // a flush starts, so a request taken in the first cycle of a flush is
  // dropped with the queue.
  sgof_skid #(
      .Width(ReqW)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .enable_i   (1'b1),
      .in_valid_i (fill.req_valid),
      .in_ready_o (fill.req_ready),
      .in_data_i  ({fill.req_beats, fill.req_addr}),
      .out_valid_o(req_valid),
      .out_ready_i(req_pop),
      .out_data_o ({req_beats, req_addr})
  );

  // ---------------------------------------------------------------------------
  // Split at 4 KB
  // ---------------------------------------------------------------------------
  assign crosses     = (req_addr[11:6] == 6'h3F) && ((3'(req_addr[5:4]) + req_beats) > 3'd4);
  assign first_beats = crosses ? (3'd4 - 3'(req_addr[5:4])) : req_beats;
  assign split_free  = !split_valid || check_load;
  assign req_pop     = split_free && req_valid && (second_pending || !crosses);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      split_valid    <= 1'b0;
      second_pending <= 1'b0;
    end else if (split_free) begin
      if (second_pending) begin
        split_valid    <= 1'b1;
        second_pending <= 1'b0;
      end else if (req_valid) begin
        split_valid    <= 1'b1;
        second_pending <= crosses;
      end else begin
        split_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_free) begin
      if (second_pending) begin
        split_addr     <= second_addr;
        split_end      <= {1'b0, second_addr} + (AddrW + 1)'({second_beats, 4'b0000});
        split_beats    <= second_beats;
        split_ends_req <= 1'b1;
      end else if (req_valid) begin
        split_addr     <= req_addr;
        split_end      <= {1'b0, req_addr} + (AddrW + 1)'({first_beats, 4'b0000});
        split_beats    <= first_beats;
        split_ends_req <= !crosses;
        second_addr    <= {req_addr[AddrW-1:12] + (AddrW - 12)'(1), 12'h000};
        second_beats   <= req_beats - first_beats;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window check
  // ---------------------------------------------------------------------------
  assign check_load = split_valid && (!check_valid || ar_grant_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      check_valid <= 1'b0;
    end else if (check_load) begin
      check_valid <= 1'b1;
    end else if (ar_grant_i) begin
      check_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_load) begin
      check_addr     <= split_addr;
      check_beats    <= split_beats;
      check_ends_req <= split_ends_req;
      check_inside   <= win_set && (split_addr >= win_lo) && (split_end <= win_hi);
    end
  end

  assign ar_valid_o = check_valid && check_inside && !blocked && !flush && (outstanding < OutW'(MaxFillOut));
  assign ar_addr_o  = check_addr;
  assign ar_beats_o = BeatsW'(check_beats);
  assign check_fail = check_valid && !check_inside && !blocked && !flush;

  // ---------------------------------------------------------------------------
  // Outstanding bursts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding    <= '0;
      burst_err_seen <= 1'b0;
    end else begin
      outstanding <= outstanding + OutW'(ar_grant_i) - OutW'(r_valid_i && r_last_i);
      if (r_valid_i) begin
        burst_err_seen <= (burst_err_seen || r_err_i) && !r_last_i;
      end
    end
  end

  // Burst entries in issue order, in RAM. An entry is written in the cycle
  // after its grant, so that the stop and AR handshake inputs reach no RAM
  // pin. The head entry is read ahead, and its successor is read in the cycle
  // of the head's last beat, so that the beats of the next burst may follow
  // straight on. A burst's first beat comes at least three cycles after its
  // grant, when its entry is loaded.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_write <= 1'b0;
    end else begin
      entry_write <= ar_grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_grant_i) begin
      entry_data <= {check_ends_req, check_addr};
    end
  end

  assign entries_stored = outstanding - OutW'(entry_write);
  assign inflight_pop = r_valid_i && r_last_i;
  assign head_read = inflight_pop ? (entries_stored > OutW'(1)) : (!head_loaded && (entries_stored != '0));
  assign head_ptr = inflight_pop ? inflight_rd_ptr + PtrW'(1) : inflight_rd_ptr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_wr_ptr <= '0;
      inflight_rd_ptr <= '0;
      head_loaded     <= 1'b0;
    end else begin
      if (entry_write) begin
        inflight_wr_ptr <= inflight_wr_ptr + PtrW'(1);
      end
      if (inflight_pop) begin
        inflight_rd_ptr <= inflight_rd_ptr + PtrW'(1);
      end
      if (head_read) begin
        head_loaded <= 1'b1;
      end else if (inflight_pop) begin
        head_loaded <= 1'b0;
      end
    end
  end

  sgof_ram_1r1w #(
      .Depth(MaxFillOut),
      .Width(AddrW + 1)
  ) u_inflight (
      .clk_i  (clk_i),
      .we_i   (entry_write),
      .waddr_i(inflight_wr_ptr),
      .wdata_i(entry_data),
      .re_i   (head_read),
      .raddr_i(head_ptr),
      .rdata_o({inflight_ends_req, inflight_addr})
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_err_o <= 1'b0;
    end else begin
      win_err_o <= check_fail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_fail) begin
      win_addr_o <= check_addr;
    end
  end

  // Bus errors leave unregistered, because the R beat is already registered
  assign bus_err_o  = r_valid_i && r_err_i && !burst_err_seen;
  assign bus_addr_o = inflight_addr;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= r_valid_i && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && !flush) begin
      rsp_data <= r_data_i;
      rsp_last <= r_last_i && inflight_ends_req;
    end
  end

  assign fill.rsp_valid = rsp_valid;
  assign fill.rsp_data = rsp_data;
  assign fill.rsp_last = rsp_last;

  assign unused_rsp_ready = fill.rsp_ready;

endmodule
