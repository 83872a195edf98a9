// =============================================================================
// sgof_sgm_regs.sv : stereo APB registers, job queue and completions
// =============================================================================

module sgof_sgm_regs
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = SgmDefaultMaxWidth,
    parameter int unsigned MAX_DISP  = SgmDefaultMaxDisp
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    output logic irq_o,

    sgof_sgm_job_if.regs job
);

  localparam int unsigned QueuePtrW = $clog2(SgmQueueDepth);
  localparam int unsigned QueueCountW = $clog2(SgmQueueDepth + 1);
  localparam int unsigned CplCountW = $clog2(SgmCplDepth + 1);
  localparam int unsigned IrqW = 3;
  localparam int unsigned CtrlW = SgmCtrlAbort + 1;

  localparam logic [31:0] ConfigValue = {5'd0, 11'(MAX_WIDTH), 8'd0, 8'(MAX_DISP)};
  localparam logic [31:0] MatchMask = 32'h137F_7FFF;
  localparam logic [31:0] TagMask = 32'h0000_FFFF;

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------
  logic                   setup;
  logic                   first_access;
  logic                   ready_q;
  logic [           11:2] request_addr_q;
  logic                   request_write_q;
  logic [      CtrlW-1:0] request_ctrl_q;
  logic [SgmRegAddrW-1:0] offset;
  logic                   in_map;
  logic                   write;

  assign setup        = psel_i && !penable_i;
  assign first_access = psel_i && penable_i && !ready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= first_access;
    end
  end

  // Gated with rst_ni so that PREADY falls in the first reset cycle, which a
  // synchronously reset flop cannot do.
  assign pready_o = ready_q && rst_ni;

  // The request holds from the setup phase to the end of the transfer, so the
  // CTRL bits are taken early and the push response can be formed from flops.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_addr_q  <= '0;
      request_write_q <= 1'b0;
      request_ctrl_q  <= '0;
    end else if (setup) begin
      request_addr_q  <= paddr_i[11:2];
      request_write_q <= pwrite_i;
      request_ctrl_q  <= pstrb_i[0] ? pwdata_i[CtrlW-1:0] : '0;
    end
  end

  assign offset = {request_addr_q[SgmRegAddrW-1:2], 2'b00};
  assign write  = ready_q && request_write_q;

  always_comb begin
    case (offset)
      SgmRegId, SgmRegConfig, SgmRegCtrl, SgmRegStatus, SgmRegSticky, SgmRegIrqStatus, SgmRegIrqEnable,
          SgmRegCplInfo, SgmRegCplAddr, SgmRegCplCycles, SgmRegCplPop, SgmRegLeftBase,
          SgmRegLeftStride, SgmRegRightBase, SgmRegRightStride, SgmRegOutBase, SgmRegOutStride,
          SgmRegSize, SgmRegMatch, SgmRegTag:
      in_map = (request_addr_q[11:SgmRegAddrW] == '0);
      default: in_map = 1'b0;
    endcase
  end

  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value, input logic [31:0] new_value,
                                              input logic [3:0] strobes);
    logic [31:0] merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobes[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic write_to(input logic [SgmRegAddrW-1:0] reg_offset);
    return write && in_map && (offset == reg_offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Staging registers
  // ---------------------------------------------------------------------------
  logic [31:0] left_base_q;
  logic [31:0] left_stride_q;
  logic [31:0] right_base_q;
  logic [31:0] right_stride_q;
  logic [31:0] out_base_q;
  logic [31:0] out_stride_q;
  logic [31:0] size_q;
  logic [31:0] match_q;
  logic [31:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      left_base_q    <= '0;
      left_stride_q  <= '0;
      right_base_q   <= '0;
      right_stride_q <= '0;
      out_base_q     <= '0;
      out_stride_q   <= '0;
      size_q         <= '0;
      match_q        <= '0;
      tag_q          <= '0;
    end else begin
      if (write_to(SgmRegLeftBase)) left_base_q <= merge_bytes(left_base_q, pwdata_i, pstrb_i);
      if (write_to(SgmRegLeftStride)) left_stride_q <= merge_bytes(left_stride_q, pwdata_i, pstrb_i);
      if (write_to(SgmRegRightBase)) right_base_q <= merge_bytes(right_base_q, pwdata_i, pstrb_i);
      if (write_to(SgmRegRightStride)) begin
        right_stride_q <= merge_bytes(right_stride_q, pwdata_i, pstrb_i);
      end
      if (write_to(SgmRegOutBase)) out_base_q <= merge_bytes(out_base_q, pwdata_i, pstrb_i);
      if (write_to(SgmRegOutStride)) out_stride_q <= merge_bytes(out_stride_q, pwdata_i, pstrb_i);
      if (write_to(SgmRegSize)) size_q <= merge_bytes(size_q, pwdata_i, pstrb_i);
      if (write_to(SgmRegMatch)) match_q <= merge_bytes(match_q, pwdata_i, pstrb_i) & MatchMask;
      if (write_to(SgmRegTag)) tag_q <= merge_bytes(tag_q, pwdata_i, pstrb_i) & TagMask;
    end
  end

  sgm_desc_t staged;

  always_comb begin
    staged.left_base    = left_base_q;
    staged.left_stride  = left_stride_q;
    staged.right_base   = right_base_q;
    staged.right_stride = right_stride_q;
    staged.out_base     = out_base_q;
    staged.out_stride   = out_stride_q;
    staged.width        = size_q[15:0];
    staged.height       = size_q[31:16];
    staged.ndisp        = match_q[MatchNdispLsb+:DispW];
    staged.p1           = match_q[MatchP1Lsb+:PenaltyW];
    staged.p2           = match_q[MatchP2Lsb+:PenaltyW];
    staged.lr_max       = match_q[MatchLrMaxLsb+:LrMaxW];
    staged.lr_en        = match_q[MatchLrEnBit];
    staged.tag          = tag_q[15:0];
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic                   ctrl_write;
  logic                   push_request;
  logic                   abort_request;
  logic                   record_valid;
  logic                   start_q;
  logic                   start_d;
  logic                   active_q;
  logic                   job_active;
  logic                   abort_accept;
  logic                   queue_full;
  logic                   push_accept;
  logic                   push_refused;
  logic [QueueCountW-1:0] queue_count;
  logic [QueueCountW-1:0] queue_count_d;

  assign ctrl_write = write_to(SgmRegCtrl);
  assign push_request = ctrl_write && request_ctrl_q[SgmCtrlPush];
  assign abort_request = ctrl_write && request_ctrl_q[SgmCtrlAbort];
  assign record_valid = job.cpl_valid;

  // The start cycle already belongs to the job, the record cycle no longer
  assign job_active = (active_q && !record_valid) || start_q;
  assign abort_accept = abort_request && job_active;

  // An abort empties the queue before a push of the same write is taken
  assign queue_full = (queue_count == QueueCountW'(SgmQueueDepth));
  assign push_refused = push_request && !abort_request && queue_full && !start_q;
  assign push_accept = push_request && !push_refused;

  assign queue_count_d = abort_request ? QueueCountW'(push_accept) :
      queue_count + QueueCountW'(push_accept) - QueueCountW'(start_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= job_active;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor queue and shadow
  // ---------------------------------------------------------------------------
  sgm_desc_t                 queue_q      [SgmQueueDepth];
  logic      [QueuePtrW-1:0] queue_wr_ptr;
  logic      [QueuePtrW-1:0] queue_rd_ptr;
  logic      [QueuePtrW-1:0] queue_slot;
  sgm_desc_t                 shadow_q;

  assign queue_slot = abort_request ? '0 : queue_wr_ptr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
      queue_count  <= '0;
    end else begin
      queue_wr_ptr <= push_accept ? queue_slot + 1'b1 : queue_slot;
      if (abort_request) begin
        queue_rd_ptr <= '0;
      end else if (start_q) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
      queue_count <= queue_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < SgmQueueDepth; e++) begin
        queue_q[e] <= '0;
      end
    end else if (push_accept) begin
      queue_q[queue_slot] <= staged;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (start_q) begin
      shadow_q <= queue_q[queue_rd_ptr];
    end
  end

  // ---------------------------------------------------------------------------
  // Completion FIFO
  // ---------------------------------------------------------------------------
  logic                     cpl_pop;
  logic                     cpl_valid;
  logic                     cpl_ready;
  sgm_cpl_t                 cpl_head;
  sgm_cpl_t                 cpl_shown;
  logic     [CplCountW-1:0] cpl_count;
  logic     [CplCountW-1:0] cpl_count_d;

  assign cpl_pop   = write_to(SgmRegCplPop);
  assign cpl_shown = cpl_valid ? cpl_head : '0;

  sgof_fifo #(
      .Width($bits(sgm_cpl_t)),
      .Depth(SgmCplDepth)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (record_valid),
      .in_ready_o (cpl_ready),
      .in_data_i  (job.cpl),
      .out_valid_o(cpl_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head),
      .count_o    (cpl_count)
  );

  assign cpl_count_d = cpl_count + CplCountW'(record_valid) - CplCountW'(cpl_pop && cpl_valid);

  // ---------------------------------------------------------------------------
  // Job start
  // ---------------------------------------------------------------------------
  // Decided a cycle ahead from the next state of the queue and the FIFO, so
  // that the start leaves from a flop.
  assign start_d = !(job_active && !record_valid) && (queue_count_d != '0)
      && (cpl_count_d != CplCountW'(SgmCplDepth));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_d;
    end
  end

  // The abort leaves unregistered so that the sequencer sees it before it
  // can write the record of a job that this unit still counts as active.
  assign job.start     = start_q;
  assign job.desc      = shadow_q;
  assign job.abort_req = abort_accept;

  // ---------------------------------------------------------------------------
  // Sticky flag and interrupts
  // ---------------------------------------------------------------------------
  logic            sticky_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic            sticky_clear;
  logic            irq_q;

  always_comb begin
    irq_set = '0;
    if (record_valid) begin
      case (job.cpl.result)
        ResDone:    irq_set[SgmIrqDone] = 1'b1;
        ResAborted: irq_set[SgmIrqAbort] = 1'b1;
        default:    irq_set[SgmIrqError] = 1'b1;
      endcase
    end
  end

  assign sticky_clear = write_to(SgmRegSticky) && pstrb_i[0] && pwdata_i[0];
  assign irq_clear    = (write_to(SgmRegIrqStatus) && pstrb_i[0]) ? pwdata_i[IrqW-1:0] : '0;

  // Set wins over a clear in the same cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sticky_q     <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      sticky_q     <= (sticky_q && !sticky_clear) || push_refused;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_to(SgmRegIrqEnable) && pstrb_i[0]) begin
        irq_enable_q <= pwdata_i[IrqW-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Push response
  // ---------------------------------------------------------------------------
  // Formed in the first access cycle from the queue and start as they will
  // stand in the second. No write acts in the first access cycle, so the next
  // state holds only the start and the record of this cycle.
  logic ahead_ctrl;
  logic ahead_push;
  logic ahead_abort;
  logic ahead_full;
  logic error_ahead;

  assign ahead_ctrl  = request_write_q && in_map && (offset == SgmRegCtrl);
  assign ahead_push  = ahead_ctrl && request_ctrl_q[SgmCtrlPush];
  assign ahead_abort = ahead_ctrl && request_ctrl_q[SgmCtrlAbort];
  assign ahead_full  = (queue_count_d == QueueCountW'(SgmQueueDepth)) && !start_d;
  assign error_ahead = !in_map || (ahead_push && !ahead_abort && ahead_full);

  // ---------------------------------------------------------------------------
  // Read data and error
  // ---------------------------------------------------------------------------
  logic [31:0] status_value;
  logic [31:0] read_value;
  logic [31:0] prdata_q;
  logic        pslverr_q;

  assign status_value = {24'd0, cpl_count, queue_count, 1'b0, job_active};

  always_comb begin
    case (offset)
      SgmRegId:          read_value = SgmIdValue;
      SgmRegConfig:      read_value = ConfigValue;
      SgmRegStatus:      read_value = status_value;
      SgmRegSticky:      read_value = 32'(sticky_q);
      SgmRegIrqStatus:   read_value = 32'(irq_status_q);
      SgmRegIrqEnable:   read_value = 32'(irq_enable_q);
      SgmRegCplInfo:     read_value = {cpl_valid, 12'd0, cpl_shown.result, cpl_shown.tag};
      SgmRegCplAddr:     read_value = cpl_shown.fail_addr;
      SgmRegCplCycles:   read_value = cpl_shown.cycles;
      SgmRegLeftBase:    read_value = left_base_q;
      SgmRegLeftStride:  read_value = left_stride_q;
      SgmRegRightBase:   read_value = right_base_q;
      SgmRegRightStride: read_value = right_stride_q;
      SgmRegOutBase:     read_value = out_base_q;
      SgmRegOutStride:   read_value = out_stride_q;
      SgmRegSize:        read_value = size_q;
      SgmRegMatch:       read_value = match_q;
      SgmRegTag:         read_value = tag_q;
      default:           read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= (first_access && !request_write_q && in_map) ? read_value : '0;
      pslverr_q <= first_access && error_ahead;
    end
  end

  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

endmodule
