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
  // APB access decode
  // ---------------------------------------------------------------------------
  logic                ready_q;
  logic                access;
  logic                write;
  logic                read;
  logic [RegAddrW-1:0] offset;
  logic                in_map;

  // PREADY is gated with rst_ni so that it falls in the first reset cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready_o = ready_q && rst_ni;
  assign access   = psel_i && penable_i && pready_o;
  assign write    = access && pwrite_i;
  assign read     = psel_i && !pwrite_i;
  assign offset   = {paddr_i[RegAddrW-1:2], 2'b00};

  always_comb begin
    case (offset)
      RegId, RegConfig, RegCtrl, RegStatus, RegSticky, RegIrqStatus, RegIrqEnable, RegCplInfo,
          RegCplAddr, RegCplCycles, RegCplPop, RegPrevBase, RegPrevStride, RegNewBase,
          RegNewStride, RegPrevPyrBase, RegNewPyrBase, RegFlowBase, RegFlowStride, RegWorkBase,
          RegSize, RegAlpha2, RegIters, RegTag:
      in_map = (paddr_i[11:RegAddrW] == '0);
      default: in_map = 1'b0;
    endcase
  end

  // Response decode, taken in the setup phase. PADDR, PWRITE, PSTRB and PWDATA
  // hold through the access phase, so PRDATA and PSLVERR can come from these
  // registers and no path runs from an APB input to an APB output.
  logic                setup;
  logic                resp_in_map_q;
  logic                resp_read_q;
  logic                resp_push_q;
  logic [RegAddrW-1:0] resp_offset_q;

  assign setup = psel_i && !penable_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resp_in_map_q <= 1'b0;
      resp_read_q   <= 1'b0;
      resp_push_q   <= 1'b0;
      resp_offset_q <= '0;
    end else if (setup) begin
      resp_in_map_q <= in_map;
      resp_read_q   <= !pwrite_i;
      resp_push_q   <= pwrite_i && in_map && (offset == RegCtrl) && pstrb_i[0] && pwdata_i[CtrlPush];
      resp_offset_q <= offset;
    end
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
  // Commands and failure hold
  // ---------------------------------------------------------------------------
  logic ctrl_write;
  logic push_request;
  logic abort_request;
  logic clear_request;
  logic job_active;
  logic abort_accept;
  logic fail_latch;
  logic hold_q;
  logic clear_pending_q;
  logic clear_now;
  logic hold_for_push;
  logic queue_full;
  logic push_accept;
  logic push_refused_hold;
  logic push_refused_full;

  assign ctrl_write        = write_to(RegCtrl) && pstrb_i[0];
  assign push_request      = ctrl_write && pwdata_i[CtrlPush];
  assign abort_request     = ctrl_write && pwdata_i[CtrlAbort];
  assign clear_request     = ctrl_write && pwdata_i[CtrlClear];

  // The take cycle already belongs to the job.
  assign job_active        = job.busy || job.take;
  assign abort_accept      = abort_request && job_active;
  assign fail_latch        = abort_accept || job.fail;

  // CLEAR acts before ABORT and PUSH of the same write. While the failed job is
  // still active the clear is parked until its completion record is written.
  assign clear_now         = clear_request && hold_q && !job_active;
  assign hold_for_push     = (hold_q && !clear_now) || fail_latch;

  assign push_refused_hold = push_request && hold_for_push;
  assign push_refused_full = push_request && !hold_for_push && queue_full && !job.take;
  assign push_accept       = push_request && !push_refused_hold && !push_refused_full;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q          <= 1'b0;
      clear_pending_q <= 1'b0;
    end else begin
      if (fail_latch) begin
        hold_q <= 1'b1;
      end else if (clear_now || (clear_pending_q && job.cpl_valid)) begin
        hold_q <= 1'b0;
      end

      if (job.cpl_valid) begin
        clear_pending_q <= 1'b0;
      end else if (clear_request && hold_q && job_active) begin
        clear_pending_q <= 1'b1;
      end
    end
  end

  assign job.abort_req = abort_accept;

  // ---------------------------------------------------------------------------
  // Descriptor queue and shadow
  // ---------------------------------------------------------------------------
  desc_t                   queue_q      [QueueDepth];
  logic  [  QueuePtrW-1:0] queue_wr_ptr;
  logic  [  QueuePtrW-1:0] queue_rd_ptr;
  logic  [QueueCountW-1:0] queue_count;
  desc_t                   shadow_q;

  assign queue_full = (queue_count == QueueCountW'(QueueDepth));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fail_latch) begin
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
      queue_count  <= '0;
    end else begin
      if (push_accept) begin
        queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (job.take) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
      queue_count <= queue_count + QueueCountW'(push_accept) - QueueCountW'(job.take);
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
    end else if (job.take) begin
      shadow_q <= queue_q[queue_rd_ptr];
    end
  end

  assign job.desc = shadow_q;

  // ---------------------------------------------------------------------------
  // Completion FIFO
  // ---------------------------------------------------------------------------
  logic                 cpl_pop;
  logic                 cpl_valid;
  logic                 cpl_ready;
  cpl_t                 cpl_head;
  cpl_t                 cpl_shown;
  logic [CplCountW-1:0] cpl_count;

  assign cpl_pop   = write_to(RegCplPop);
  assign cpl_shown = cpl_valid ? cpl_head : '0;

  sgof_fifo #(
      .Width($bits(cpl_t)),
      .Depth(CplDepth)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (job.cpl_valid),
      .in_ready_o (cpl_ready),
      .in_data_i  (job.cpl),
      .out_valid_o(cpl_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head),
      .count_o    (cpl_count)
  );

  assign job.avail = (queue_count != '0) && cpl_ready && !hold_q && !job.busy;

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
    if (job.cpl_valid) begin
      case (job.cpl.result)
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
  // Read data and error
  // ---------------------------------------------------------------------------
  logic [31:0] status_value;
  logic [31:0] read_value;

  assign status_value = {24'd0, cpl_count, queue_count, hold_q, job_active};

  always_comb begin
    read_value = '0;
    case (resp_offset_q)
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

  assign prdata_o  = (read && resp_read_q && resp_in_map_q) ? read_value : '0;
  assign pslverr_o = access && (!resp_in_map_q || (resp_push_q && (hold_for_push || (queue_full && !job.take))));

endmodule
