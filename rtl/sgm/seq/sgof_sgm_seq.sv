// =============================================================================
// sgof_sgm_seq.sv : stereo job check, DMA commands and drain
// =============================================================================

module sgof_sgm_seq
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = SgmDefaultMaxWidth,
    parameter int unsigned MAX_DISP  = SgmDefaultMaxDisp
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_sgm_job_if.seq job,
    sgof_sgm_ctl_if.seq ctl,

    sgof_dma_cmd_if.ctl left_cmd,
    sgof_dma_cmd_if.ctl right_cmd,
    sgof_dma_cmd_if.ctl even_cmd,
    sgof_dma_cmd_if.ctl odd_cmd,
    sgof_dma_ctl_if.ctl dma
);

  localparam int unsigned NumCh = 4;
  localparam int unsigned ChLeft = 0;
  localparam int unsigned ChRight = 1;
  localparam int unsigned ChEven = 2;
  localparam int unsigned ChOdd = 3;
  localparam int unsigned NumBuf = 3;
  localparam int unsigned BufLeft = 0;
  localparam int unsigned BufRight = 1;
  localparam int unsigned BufOut = 2;
  localparam int unsigned CycleW = 32;
  localparam int unsigned SliceW = 16;
  localparam int unsigned PartW = SliceW + DimW;
  localparam int unsigned ProductW = AddrW + DimW;
  localparam int unsigned EndW = AddrW + 2;
  localparam int unsigned CheckSteps = 5;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqCheck,
    SeqIssue,
    SeqRun,
    SeqEnd,
    SeqStop,
    SeqSettle,
    SeqDrain,
    SeqFlush,
    SeqComplete
  } seq_state_e;

  // Field rules of the descriptor, one flag each
  typedef enum int unsigned {
    RuleNdispStep,
    RuleNdispMin,
    RuleNdispMax,
    RuleWidthMin,
    RuleWidthMax,
    RuleHeightMin,
    RuleHeightMax,
    RuleP1Min,
    RuleP2Min,
    RuleAligned,
    RuleLeftStride,
    RuleRightStride,
    RuleOutStride,
    NumRules
  } rule_e;

  seq_state_e                  state_q;
  seq_state_e                  state_d;
  logic       [CheckSteps-1:0] step_q;
  logic       [CheckSteps-1:0] step_d;

  // ---------------------------------------------------------------------------
  // Descriptor copy
  // ---------------------------------------------------------------------------
  // The shadow sits in the register unit, so the multipliers take their
  // operands from this local copy to keep the wire out of the multiply stage.
  // It is taken even when the job is aborted in its start cycle, because the
  // record carries its tag.
  sgm_desc_t                   desc_q;
  logic                        take_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= job.start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (take_q) begin
      desc_q <= job.desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Field rules
  // ---------------------------------------------------------------------------
  logic [NumRules-1:0] rule;
  logic [NumRules-1:0] rule_q;

  always_comb begin
    rule = '0;
    rule[RuleNdispStep] = (desc_q.ndisp[3:0] == '0);
    rule[RuleNdispMin] = (desc_q.ndisp >= DispW'(MinDisp));
    rule[RuleNdispMax] = (desc_q.ndisp <= DispW'(MAX_DISP));
    rule[RuleWidthMin] = (desc_q.width >= 16'(desc_q.ndisp));
    rule[RuleWidthMax] = (desc_q.width <= 16'(MAX_WIDTH));
    rule[RuleHeightMin] = (desc_q.height >= 16'(MinHeight));
    rule[RuleHeightMax] = (desc_q.height <= 16'(MaxHeight));
    rule[RuleP1Min] = (desc_q.p1 != '0);
    rule[RuleP2Min] = (desc_q.p2 >= desc_q.p1);
    rule[RuleAligned]     = ({desc_q.left_base[3:0], desc_q.left_stride[3:0], desc_q.right_base[3:0],
                              desc_q.right_stride[3:0], desc_q.out_base[3:0], desc_q.out_stride[3:0]} == '0);
    rule[RuleLeftStride] = (desc_q.left_stride >= AddrW'(desc_q.width));
    rule[RuleRightStride] = (desc_q.right_stride >= AddrW'(desc_q.width));
    rule[RuleOutStride] = (desc_q.out_stride >= AddrW'({desc_q.width, 1'b0}));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rule_q <= '0;
    end else if (step_q[1]) begin
      rule_q <= rule;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer ends
  // ---------------------------------------------------------------------------
  // base + stride * H per buffer. A 16 x 12 bit slice product is about 1.5 ns
  // at the slow corner, so the slices, their sum and the base add each take
  // a stage. A height above 4095 fails its field rule, so 12 bits suffice.
  logic [NumBuf-1:0][   AddrW-1:0] buf_base;
  logic [NumBuf-1:0][   AddrW-1:0] buf_stride;
  logic [NumBuf-1:0][   PartW-1:0] part_low_q;
  logic [NumBuf-1:0][   PartW-1:0] part_high_q;
  logic [NumBuf-1:0][ProductW-1:0] product_q;
  logic [NumBuf-1:0][    EndW-1:0] end_q;
  logic [NumBuf-1:0]               beyond_q;
  logic [NumBuf-1:0]               fits;
  logic [  DimW-1:0]               rows;
  logic [ AddrW-1:0]               odd_base_q;

  assign buf_base[BufLeft]    = desc_q.left_base;
  assign buf_base[BufRight]   = desc_q.right_base;
  assign buf_base[BufOut]     = desc_q.out_base;
  assign buf_stride[BufLeft]  = desc_q.left_stride;
  assign buf_stride[BufRight] = desc_q.right_stride;
  assign buf_stride[BufOut]   = desc_q.out_stride;
  assign rows                 = desc_q.height[DimW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      part_low_q  <= '0;
      part_high_q <= '0;
    end else if (step_q[1]) begin
      for (int unsigned b = 0; b < NumBuf; b++) begin
        part_low_q[b]  <= PartW'(buf_stride[b][SliceW-1:0]) * PartW'(rows);
        part_high_q[b] <= PartW'(buf_stride[b][AddrW-1:SliceW]) * PartW'(rows);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      product_q  <= '0;
      odd_base_q <= '0;
    end else if (step_q[2]) begin
      for (int unsigned b = 0; b < NumBuf; b++) begin
        product_q[b] <= ProductW'(part_low_q[b]) + (ProductW'(part_high_q[b]) << SliceW);
      end
      odd_base_q <= desc_q.out_base + desc_q.out_stride;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      end_q    <= '0;
      beyond_q <= '0;
    end else if (step_q[3]) begin
      for (int unsigned b = 0; b < NumBuf; b++) begin
        end_q[b]    <= EndW'(buf_base[b]) + EndW'(product_q[b][AddrW:0]);
        beyond_q[b] <= (product_q[b][ProductW-1:AddrW+1] != '0);
      end
    end
  end

  // The end may equal 2^32 but not pass it
  always_comb begin
    for (int unsigned b = 0; b < NumBuf; b++) begin
      fits[b] = !beyond_q[b] && !end_q[b][AddrW+1] && (!end_q[b][AddrW] || (end_q[b][AddrW-1:0] == '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  dma_cmd_t [NumCh-1:0] cmd;
  logic     [NumCh-1:0] cmd_valid_q;
  logic     [NumCh-1:0] cmd_valid_d;
  logic     [NumCh-1:0] cmd_ready;
  logic     [NumCh-1:0] cmd_done;
  logic     [NumCh-1:0] done_wait_q;
  logic     [NumCh-1:0] done_wait_d;
  logic     [AddrW-1:0] map_stride;

  assign map_stride = {desc_q.out_stride[AddrW-2:0], 1'b0};

  always_comb begin
    cmd[ChLeft].base     = desc_q.left_base;
    cmd[ChLeft].stride   = desc_q.left_stride;
    cmd[ChLeft].row_len  = desc_q.width[DimW-1:0];
    cmd[ChLeft].rows     = rows;
    cmd[ChLeft].esize    = Elem1;
    cmd[ChLeft].win_lo   = desc_q.left_base;
    cmd[ChLeft].win_hi   = end_q[BufLeft][AddrW:0];

    cmd[ChRight].base    = desc_q.right_base;
    cmd[ChRight].stride  = desc_q.right_stride;
    cmd[ChRight].row_len = desc_q.width[DimW-1:0];
    cmd[ChRight].rows    = rows;
    cmd[ChRight].esize   = Elem1;
    cmd[ChRight].win_lo  = desc_q.right_base;
    cmd[ChRight].win_hi  = end_q[BufRight][AddrW:0];

    cmd[ChEven].base     = desc_q.out_base;
    cmd[ChEven].stride   = map_stride;
    cmd[ChEven].row_len  = desc_q.width[DimW-1:0];
    cmd[ChEven].rows     = (rows >> 1) + DimW'(rows[0]);
    cmd[ChEven].esize    = Elem2;
    cmd[ChEven].win_lo   = desc_q.out_base;
    cmd[ChEven].win_hi   = end_q[BufOut][AddrW:0];

    cmd[ChOdd].base      = odd_base_q;
    cmd[ChOdd].stride    = map_stride;
    cmd[ChOdd].row_len   = desc_q.width[DimW-1:0];
    cmd[ChOdd].rows      = rows >> 1;
    cmd[ChOdd].esize     = Elem2;
    cmd[ChOdd].win_lo    = desc_q.out_base;
    cmd[ChOdd].win_hi    = end_q[BufOut][AddrW:0];
  end

  assign cmd_ready = {odd_cmd.ready, even_cmd.ready, right_cmd.ready, left_cmd.ready};
  assign cmd_done  = {odd_cmd.done, even_cmd.done, right_cmd.done, left_cmd.done};

  // ---------------------------------------------------------------------------
  // Datapath configuration
  // ---------------------------------------------------------------------------
  sgm_cfg_t cfg_next;

  always_comb begin
    cfg_next.width  = desc_q.width[DimW-1:0];
    cfg_next.height = rows;
    cfg_next.ndisp  = desc_q.ndisp;
    cfg_next.groups = desc_q.ndisp[DispW-1:LaneW];
    cfg_next.p1     = desc_q.p1;
    cfg_next.p2     = desc_q.p2;
    cfg_next.lr_en  = desc_q.lr_en;
    cfg_next.lr_max = desc_q.lr_max;
  end

  // ---------------------------------------------------------------------------
  // Failures
  // ---------------------------------------------------------------------------
  logic open_to_fail;
  logic abort_now;
  logic error_now;
  logic fail_now;

  // An error between jobs belongs to no job and is dropped. The register unit
  // sends an abort only while it counts the job as active, which includes
  // the start cycle.
  assign open_to_fail = (state_q == SeqCheck) || (state_q == SeqIssue) || (state_q == SeqRun)
      || (state_q == SeqEnd);
  assign abort_now = job.abort_req && (job.start || open_to_fail);
  assign error_now = dma.err_valid && open_to_fail;
  assign fail_now = abort_now || error_now;

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  result_e               result_q;
  result_e               result_d;
  logic     [ AddrW-1:0] fail_addr_q;
  logic     [ AddrW-1:0] fail_addr_d;
  logic     [CycleW-1:0] cycles_q;
  logic     [CycleW-1:0] cycles_d;
  logic                  start_q;
  logic                  start_d;
  sgm_cfg_t              cfg_q;
  sgm_cfg_t              cfg_d;

  always_comb begin
    state_d     = state_q;
    step_d      = {step_q[CheckSteps-2:0], 1'b0};
    result_d    = result_q;
    fail_addr_d = fail_addr_q;
    cycles_d    = cycles_q;
    start_d     = 1'b0;
    cfg_d       = cfg_q;
    cmd_valid_d = cmd_valid_q & ~cmd_ready;
    done_wait_d = done_wait_q & ~cmd_done;

    // Two in the cycle after the start, because the count includes both the
    // start cycle and the completion cycle.
    if (job.start) begin
      cycles_d = CycleW'(2);
    end else if (state_q != SeqIdle) begin
      cycles_d = cycles_q + 1'b1;
    end

    case (state_q)
      SeqIdle: begin
        if (job.start) begin
          state_d     = SeqCheck;
          step_d[0]   = 1'b1;
          result_d    = ResDone;
          fail_addr_d = '0;
        end
      end

      SeqCheck: begin
        if (step_q[CheckSteps-1]) begin
          if ((rule_q == '1) && (fits == '1)) begin
            state_d     = SeqIssue;
            cmd_valid_d = '1;
            done_wait_d = '1;
          end else begin
            state_d  = SeqComplete;
            result_d = ResInvalid;
          end
        end
      end

      // The write channels drop words that arrive before their command, so
      // the datapath starts only once every command has been taken.
      SeqIssue: begin
        if (cmd_valid_d == '0) begin
          state_d = SeqRun;
          start_d = 1'b1;
          cfg_d   = cfg_next;
        end
      end

      SeqRun: begin
        if (done_wait_q == '0) begin
          state_d = SeqEnd;
        end
      end

      // A bus error on the last B response is reported a cycle after the
      // done pulse of its channel. The job stays open a further cycle as
      // margin, because a DONE record cannot be taken back.
      SeqEnd: state_d = SeqComplete;

      // A burst taken in the cycle before stop may not show in idle yet, so
      // idle is sampled from the third stop cycle on.
      SeqStop:   state_d = SeqSettle;
      SeqSettle: state_d = SeqDrain;
      SeqDrain: begin
        if (dma.idle) begin
          state_d = SeqFlush;
        end
      end
      SeqFlush:  state_d = SeqComplete;

      SeqComplete: state_d = SeqIdle;

      default: state_d = SeqIdle;
    endcase

    // Abort wins over an error of the same cycle. Commands not yet taken are
    // withdrawn, because the DMA refuses commands under stop. A start that
    // the failure cancels leaves the datapath configuration as it was, which
    // changes only with the start.
    if (fail_now) begin
      state_d     = SeqStop;
      step_d      = '0;
      start_d     = 1'b0;
      cfg_d       = cfg_q;
      cmd_valid_d = '0;
      done_wait_d = '0;
      if (abort_now) begin
        result_d    = ResAborted;
        fail_addr_d = '0;
      end else begin
        result_d    = (dma.err_kind == DmaErrWindow) ? ResWinErr : ResBusErr;
        fail_addr_d = dma.err_addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= SeqIdle;
      step_q      <= '0;
      result_q    <= ResDone;
      fail_addr_q <= '0;
      cycles_q    <= '0;
      start_q     <= 1'b0;
      cfg_q       <= '0;
      cmd_valid_q <= '0;
      done_wait_q <= '0;
    end else begin
      state_q     <= state_d;
      step_q      <= step_d;
      result_q    <= result_d;
      fail_addr_q <= fail_addr_d;
      cycles_q    <= cycles_d;
      start_q     <= start_d;
      cfg_q       <= cfg_d;
      cmd_valid_q <= cmd_valid_d;
      done_wait_q <= done_wait_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic cpl_valid_q;
  logic flush_q;
  logic stop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      flush_q     <= 1'b0;
      stop_q      <= 1'b0;
    end else begin
      cpl_valid_q <= (state_d == SeqComplete);
      flush_q <= (state_d == SeqFlush);
      stop_q      <= (state_d == SeqStop) || (state_d == SeqSettle) || (state_d == SeqDrain)
          || (state_d == SeqFlush);
    end
  end

  assign job.cpl_valid     = cpl_valid_q;
  assign job.cpl.tag       = desc_q.tag;
  assign job.cpl.result    = result_q;
  assign job.cpl.fail_addr = fail_addr_q;
  assign job.cpl.cycles    = cycles_q;

  assign ctl.start         = start_q;
  assign ctl.flush         = flush_q;
  assign ctl.cfg           = cfg_q;

  assign dma.stop          = stop_q;

  assign left_cmd.valid    = cmd_valid_q[ChLeft];
  assign left_cmd.cmd      = cmd[ChLeft];
  assign right_cmd.valid   = cmd_valid_q[ChRight];
  assign right_cmd.cmd     = cmd[ChRight];
  assign even_cmd.valid    = cmd_valid_q[ChEven];
  assign even_cmd.cmd      = cmd[ChEven];
  assign odd_cmd.valid     = cmd_valid_q[ChOdd];
  assign odd_cmd.cmd       = cmd[ChOdd];

endmodule
