// =============================================================================
// sgof_regs.sv : APB registers, descriptor queue and completion FIFO
// =============================================================================

module sgof_regs
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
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

    sgof_job_if.regs job,

    output logic irq_o
);

  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned CplCountW = $clog2(CplDepth + 1);
  localparam int unsigned IrqW = 3;
  localparam int unsigned StickyW = 2;

  localparam logic [31:0] ConfigValue = {5'd0, 11'(MAX_WIDTH), 8'd0, 4'(PYR_LEVELS), 4'(NUM_STAGES)};

  // ---------------------------------------------------------------------------
  // APB phases and request registers
  // ---------------------------------------------------------------------------
  // Every transfer has one wait state. The setup phase loads the request, the
  // first access cycle forms PRDATA and PSLVERR in flops, and a write takes
  // effect in the second access cycle, in which PREADY is high.
  logic                setup;
  logic                first_access;
  logic                ready_q;
  logic [        11:2] request_addr_q;
  logic                request_write_q;
  logic [ CtrlClear:0] request_ctrl_q;
  logic [RegAddrW-1:0] offset;
  logic                in_map;
  logic                write;

  assign setup        = psel_i && !penable_i;
  assign first_access = psel_i && penable_i && !ready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= first_access;
    end
  end

  // PREADY is gated with rst_ni so that it falls in the first reset cycle,
  // which a flop with a synchronous reset cannot do.
  assign pready_o = ready_q && rst_ni;

  // PADDR, PWRITE, PSTRB and PWDATA hold from the setup phase to the end of
  // the transfer, so the CTRL bits can be taken in the setup phase.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_addr_q  <= '0;
      request_write_q <= 1'b0;
      request_ctrl_q  <= '0;
    end else if (setup) begin
      request_addr_q  <= paddr_i[11:2];
      request_write_q <= pwrite_i;
      request_ctrl_q  <= pstrb_i[0] ? pwdata_i[CtrlClear:0] : '0;
    end
  end

  assign offset = {request_addr_q[RegAddrW-1:2], 2'b00};
  assign write  = ready_q && request_write_q;

  always_comb begin
    case (offset)
      RegId, RegConfig, RegCtrl, RegStatus, RegSticky, RegIrqStatus, RegIrqEnable, RegCplInfo,
          RegCplAddr, RegCplCycles, RegCplPop, RegPrevBase, RegPrevStride, RegNewBase,
          RegNewStride, RegPrevPyrBase, RegNewPyrBase, RegFlowBase, RegFlowStride, RegWorkBase,
          RegSize, RegAlpha2, RegIters, RegTag:
      in_map = (request_addr_q[11:RegAddrW] == '0);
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

  function automatic logic write_to(input logic [RegAddrW-1:0] reg_offset);
    return write && in_map && (offset == reg_offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Staging registers
  // ---------------------------------------------------------------------------
  logic [31:0] prev_base_q;
  logic [31:0] prev_stride_q;
  logic [31:0] new_base_q;
  logic [31:0] new_stride_q;
  logic [31:0] prev_pyr_base_q;
  logic [31:0] new_pyr_base_q;
  logic [31:0] flow_base_q;
  logic [31:0] flow_stride_q;
  logic [31:0] work_base_q;
  logic [31:0] size_q;
  logic [31:0] alpha2_q;
  logic [31:0] iters_q;
  logic [31:0] tag_q;

  localparam logic [31:0] Alpha2Mask = 32'h00FF_FFFF;
  localparam logic [31:0] ItersMask = 32'h7F7F_7F7F;
  localparam logic [31:0] TagMask = 32'h0001_FFFF;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_base_q     <= '0;
      prev_stride_q   <= '0;
      new_base_q      <= '0;
      new_stride_q    <= '0;
      prev_pyr_base_q <= '0;
      new_pyr_base_q  <= '0;
      flow_base_q     <= '0;
      flow_stride_q   <= '0;
      work_base_q     <= '0;
      size_q          <= '0;
      alpha2_q        <= '0;
      iters_q         <= '0;
      tag_q           <= '0;
    end else begin
      if (write_to(RegPrevBase)) prev_base_q <= merge_bytes(prev_base_q, pwdata_i, pstrb_i);
      if (write_to(RegPrevStride)) prev_stride_q <= merge_bytes(prev_stride_q, pwdata_i, pstrb_i);
      if (write_to(RegNewBase)) new_base_q <= merge_bytes(new_base_q, pwdata_i, pstrb_i);
      if (write_to(RegNewStride)) new_stride_q <= merge_bytes(new_stride_q, pwdata_i, pstrb_i);
      if (write_to(RegPrevPyrBase)) begin
        prev_pyr_base_q <= merge_bytes(prev_pyr_base_q, pwdata_i, pstrb_i);
      end
      if (write_to(RegNewPyrBase)) begin
        new_pyr_base_q <= merge_bytes(new_pyr_base_q, pwdata_i, pstrb_i);
      end
      if (write_to(RegFlowBase)) flow_base_q <= merge_bytes(flow_base_q, pwdata_i, pstrb_i);
      if (write_to(RegFlowStride)) flow_stride_q <= merge_bytes(flow_stride_q, pwdata_i, pstrb_i);
      if (write_to(RegWorkBase)) work_base_q <= merge_bytes(work_base_q, pwdata_i, pstrb_i);
      if (write_to(RegSize)) size_q <= merge_bytes(size_q, pwdata_i, pstrb_i);
      if (write_to(RegAlpha2)) alpha2_q <= merge_bytes(alpha2_q, pwdata_i, pstrb_i) & Alpha2Mask;
      if (write_to(RegIters)) iters_q <= merge_bytes(iters_q, pwdata_i, pstrb_i) & ItersMask;
      if (write_to(RegTag)) tag_q <= merge_bytes(tag_q, pwdata_i, pstrb_i) & TagMask;
    end
  end

  // Descriptor as pushed. A zero ALPHA2 is pushed as one, because the
  // reciprocal unit needs a denominator of at least one.
  desc_t staged;

  always_comb begin
    staged.prev_base     = prev_base_q;
    staged.prev_stride   = prev_stride_q;
    staged.new_base      = new_base_q;
    staged.new_stride    = new_stride_q;
    staged.prev_pyr_base = prev_pyr_base_q;
    staged.new_pyr_base  = new_pyr_base_q;
    staged.flow_base     = flow_base_q;
    staged.flow_stride   = flow_stride_q;
    staged.work_base     = work_base_q;
    staged.width         = size_q[15:0];
    staged.height        = size_q[31:16];
    staged.alpha2        = (alpha2_q[Alpha2W-1:0] == '0) ? Alpha2W'(1'b1) : alpha2_q[Alpha2W-1:0];
    for (int unsigned l = 0; l < 4; l++) begin
      staged.iters[l] = iters_q[8*l+:IterW];
    end
    staged.tag      = tag_q[15:0];
    staged.pyr_only = tag_q[16];
  end

  // ---------------------------------------------------------------------------
  // Sequencer reports
  // ---------------------------------------------------------------------------
  logic fail_in_q;
  logic record_valid_q;
  cpl_t record_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_in_q      <= 1'b0;
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else begin
      fail_in_q      <= job.fail;
      record_valid_q <= job.cpl_valid;
      record_q       <= job.cpl;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands and failure hold
  // ---------------------------------------------------------------------------
  logic ctrl_write;
  logic push_request;
  logic abort_request;
  logic clear_request;
  logic start_q;
  logic start_d;
  logic active_q;
  logic job_active;
  logic abort_accept;
  logic fail_latch;
  logic hold_q;
  logic hold_d;
  logic clear_pending_q;
  logic clear_now;
  logic hold_for_push;
  logic queue_full;
  logic push_accept;
  logic push_refused_hold;
  logic push_refused_full;

  assign ctrl_write        = write_to(RegCtrl);
  assign push_request      = ctrl_write && request_ctrl_q[CtrlPush];
  assign abort_request     = ctrl_write && request_ctrl_q[CtrlAbort];
  assign clear_request     = ctrl_write && request_ctrl_q[CtrlClear];

  // The start cycle already belongs to the job, the record cycle no longer.
  assign job_active        = (active_q && !record_valid_q) || start_q;
  assign abort_accept      = abort_request && job_active;
  assign fail_latch        = abort_accept || fail_in_q;

  // CLEAR acts before ABORT and PUSH of the same write. While the failed job is
  // still active the clear is parked until its completion record is written.
  assign clear_now         = clear_request && hold_q && !job_active;
  assign hold_for_push     = (hold_q && !clear_now) || fail_latch;

  assign push_refused_hold = push_request && hold_for_push;
  assign push_refused_full = push_request && !hold_for_push && queue_full && !start_q;
  assign push_accept       = push_request && !push_refused_hold && !push_refused_full;

  assign hold_d            = fail_latch || (hold_q && !clear_now && !(clear_pending_q && record_valid_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q          <= 1'b0;
      clear_pending_q <= 1'b0;
      active_q        <= 1'b0;
    end else begin
      hold_q   <= hold_d;
      active_q <= job_active;

      if (record_valid_q) begin
        clear_pending_q <= 1'b0;
      end else if (clear_request && hold_q && job_active) begin
        clear_pending_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor queue and shadow
  // ---------------------------------------------------------------------------
  desc_t                   queue_q       [QueueDepth];
  logic  [  QueuePtrW-1:0] queue_wr_ptr;
  logic  [  QueuePtrW-1:0] queue_rd_ptr;
  logic  [QueueCountW-1:0] queue_count;
  logic  [QueueCountW-1:0] queue_count_d;
  desc_t                   shadow_q;

  assign queue_full    = (queue_count == QueueCountW'(QueueDepth));
  assign queue_count_d = fail_latch ? '0 :
      queue_count + QueueCountW'(push_accept) - QueueCountW'(start_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fail_latch) begin
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
    end else begin
      if (push_accept) begin
        queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (start_q) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_accept) begin
      queue_q[queue_wr_ptr] <= staged;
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
  logic                 aborted_q;
  logic                 failed_q;
  cpl_t                 record;
  logic                 cpl_pop;
  logic                 cpl_valid;
  logic                 cpl_ready;
  cpl_t                 cpl_head;
  cpl_t                 cpl_shown;
  logic [CplCountW-1:0] cpl_count;
  logic [CplCountW-1:0] cpl_count_d;

  // The sequencer sees an abort two cycles after it is accepted here, so it
  // may already have ended the job or met an error first. An abort accepted
  // while the job is active and not yet failed sets the result here instead.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
      failed_q  <= 1'b0;
    end else begin
      aborted_q <= (aborted_q && !start_q) || (abort_accept && !(failed_q && !start_q));
      failed_q  <= (failed_q && !start_q) || fail_latch;
    end
  end

  always_comb begin
    record = record_q;
    if (aborted_q) begin
      record.result    = ResAborted;
      record.fail_addr = '0;
    end
  end

  assign cpl_pop   = write_to(RegCplPop);
  assign cpl_shown = cpl_valid ? cpl_head : '0;

  sgof_fifo #(
      .Width($bits(cpl_t)),
      .Depth(CplDepth)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (record_valid_q),
      .in_ready_o (cpl_ready),
      .in_data_i  (record),
      .out_valid_o(cpl_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head),
      .count_o    (cpl_count)
  );

  assign cpl_count_d = cpl_count + CplCountW'(record_valid_q) - CplCountW'(cpl_pop && cpl_valid);

  // ---------------------------------------------------------------------------
  // Job start
  // ---------------------------------------------------------------------------
  // The start is decided a cycle ahead from the next state of the queue, the
  // completion FIFO and the hold, so that it leaves for the sequencer from a
  // flop and a push in the start cycle can be answered from flops.
  logic abort_q;

  assign start_d = !job_active && (queue_count_d != '0) && (cpl_count_d != CplCountW'(CplDepth)) && !hold_d;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      start_q <= start_d;
      abort_q <= abort_accept;
    end
  end

  assign job.start     = start_q;
  assign job.desc      = shadow_q;
  assign job.abort_req = abort_q;

  // ---------------------------------------------------------------------------
  // Sticky flags and interrupts
  // ---------------------------------------------------------------------------
  logic [StickyW-1:0] sticky_q;
  logic [StickyW-1:0] sticky_set;
  logic [   IrqW-1:0] irq_status_q;
  logic [   IrqW-1:0] irq_enable_q;
  logic [   IrqW-1:0] irq_set;
  logic               irq_q;

  always_comb begin
    sticky_set                  = '0;
    sticky_set[StickyQueueFull] = push_refused_full;
    sticky_set[StickyHoldPush]  = push_refused_hold;

    irq_set                     = '0;
    if (record_valid_q) begin
      case (record.result)
        ResDone:    irq_set[IrqDone] = 1'b1;
        ResAborted: irq_set[IrqAbort] = 1'b1;
        ResInvalid, ResBusErr, ResWinErr: irq_set[IrqError] = 1'b1;
        default:    irq_set[IrqError] = 1'b1;
      endcase
    end
  end

  // Set wins over a write-one-to-clear in the same cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sticky_q     <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      sticky_q <= (sticky_q & ~((write_to(
          RegSticky
      ) && pstrb_i[0]) ? pwdata_i[StickyW-1:0] : '0)) | sticky_set;
      irq_status_q <= (irq_status_q & ~((write_to(
          RegIrqStatus
      ) && pstrb_i[0]) ? pwdata_i[IrqW-1:0] : '0)) | irq_set;
      if (write_to(RegIrqEnable) && pstrb_i[0]) begin
        irq_enable_q <= pwdata_i[IrqW-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Push response
  // ---------------------------------------------------------------------------
  // A push acts in the second access cycle, but PSLVERR is formed in the
  // first, from the next state of the hold, the queue and the start. The
  // failure and completion reports of that cycle enter unregistered and come
  // last, the completion selecting between the two outcomes formed for it.
  logic ahead_ctrl;
  logic ahead_push;
  logic ahead_abort;
  logic ahead_clear;
  logic ahead_full;
  logic error_in_job;
  logic error_after_record;
  logic error_ahead;

  function automatic logic push_refused(input logic active);
    logic clear_first;
    logic hold_kept;
    clear_first = ahead_clear && hold_d && !active;
    hold_kept   = (hold_d && !clear_first) || (ahead_abort && active);
    return ahead_push && (hold_kept || ahead_full);
  endfunction

  assign ahead_ctrl         = request_write_q && in_map && (offset == RegCtrl);
  assign ahead_push         = ahead_ctrl && request_ctrl_q[CtrlPush];
  assign ahead_abort        = ahead_ctrl && request_ctrl_q[CtrlAbort];
  assign ahead_clear        = ahead_ctrl && request_ctrl_q[CtrlClear];
  assign ahead_full         = (queue_count_d == QueueCountW'(QueueDepth)) && !start_d;
  assign error_in_job       = !in_map || push_refused(job_active || start_d);
  assign error_after_record = !in_map || push_refused(start_d);
  assign error_ahead        = (job.cpl_valid ? error_after_record : error_in_job) || (ahead_push && job.fail);

  // ---------------------------------------------------------------------------
  // Read data and error
  // ---------------------------------------------------------------------------
  logic [31:0] status_value;
  logic [31:0] read_value;
  logic [31:0] prdata_q;
  logic        pslverr_q;

  assign status_value = {24'd0, cpl_count, queue_count, hold_q, job_active};

  always_comb begin
    read_value = '0;
    case (offset)
      RegId:          read_value = IdValue;
      RegConfig:      read_value = ConfigValue;
      RegStatus:      read_value = status_value;
      RegSticky:      read_value = 32'(sticky_q);
      RegIrqStatus:   read_value = 32'(irq_status_q);
      RegIrqEnable:   read_value = 32'(irq_enable_q);
      RegCplInfo:     read_value = {cpl_valid, 12'd0, cpl_shown.result, cpl_shown.tag};
      RegCplAddr:     read_value = cpl_shown.fail_addr;
      RegCplCycles:   read_value = cpl_shown.cycles;
      RegPrevBase:    read_value = prev_base_q;
      RegPrevStride:  read_value = prev_stride_q;
      RegNewBase:     read_value = new_base_q;
      RegNewStride:   read_value = new_stride_q;
      RegPrevPyrBase: read_value = prev_pyr_base_q;
      RegNewPyrBase:  read_value = new_pyr_base_q;
      RegFlowBase:    read_value = flow_base_q;
      RegFlowStride:  read_value = flow_stride_q;
      RegWorkBase:    read_value = work_base_q;
      RegSize:        read_value = size_q;
      RegAlpha2:      read_value = alpha2_q;
      RegIters:       read_value = iters_q;
      RegTag:         read_value = tag_q;
      default:        read_value = '0;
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
