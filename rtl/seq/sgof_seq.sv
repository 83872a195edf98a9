// =============================================================================
// sgof_seq.sv : job sequencer, pass schedule and DMA commands
// =============================================================================

module sgof_seq
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_job_if.seq     job,
    sgof_pass_if.seq    pass,
    sgof_dma_ctl_if.ctl dma_ctl,

    sgof_dma_cmd_if.ctl rd0_cmd,
    sgof_dma_cmd_if.ctl rd1_cmd,
    sgof_dma_cmd_if.ctl wr0_cmd,
    sgof_dma_cmd_if.ctl wr1_cmd,
    sgof_dma_cmd_if.ctl wr2_cmd,
    sgof_dma_cmd_if.ctl fill_cmd
);

  localparam int unsigned NumCh = 6;
  localparam int unsigned ChRead0 = 0;
  localparam int unsigned ChRead1 = 1;
  localparam int unsigned ChWrite0 = 2;
  localparam int unsigned ChWrite1 = 3;
  localparam int unsigned ChWrite2 = 4;
  localparam int unsigned ChFill = 5;
  localparam int unsigned CycleW = 32;
  localparam int unsigned TopLevel = PYR_LEVELS - 1;

  // The fill channel has no natural end and never reports done.
  localparam logic [NumCh-1:0] DoneMask = ~(NumCh'(1'b1) << ChFill);

  typedef enum logic [3:0] {
    SeqIdle,
    SeqGeom,
    SeqInvalid,
    SeqSetup,
    SeqWindow,
    SeqRun,
    SeqStop,
    SeqSettle,
    SeqDrain,
    SeqFlush,
    SeqComplete
  } seq_state_e;

  typedef struct packed {
    logic [AddrW-1:0] base;
    logic [AddrW-1:0] offset;
    logic [AddrW-1:0] stride;
    logic [AddrW:0]   size;
    logic [DimW-1:0]  row_len;
    logic [DimW-1:0]  rows;
    elem_size_e       esize;
  } region_t;

  seq_state_e                            state_q;
  seq_state_e                            state_d;
  seq_state_e                            state_next;
  logic                                  busy;
  logic                                  failed_q;
  logic                                  failed_d;
  result_e                               result_q;
  result_e                               result_d;
  logic       [    AddrW-1:0]            fail_addr_q;
  logic       [    AddrW-1:0]            fail_addr_d;
  logic       [   CycleW-1:0]            cycles_q;
  logic       [   CycleW-1:0]            cycles_d;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // The abort and the DMA error report are not registered here, because a
  // failure must raise stop one cycle after the error report to keep the
  // quiet window of the interface datasheet. They reach only stop, the
  // failure report, the command valids, the pass start and the failure
  // registers below.
  desc_t                                 desc_q;
  logic                                  idle_q;
  logic                                  start_in_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_q     <= '0;
      idle_q     <= 1'b0;
      start_in_q <= 1'b0;
    end else begin
      desc_q     <= job.desc;
      idle_q     <= dma_ctl.idle;
      start_in_q <= job.start;
    end
  end

  // ---------------------------------------------------------------------------
  // Validation and layout
  // ---------------------------------------------------------------------------
  logic                                  geom_start_q;
  logic                                  geom_start_d;
  logic                                  geom_done;
  logic                                  geom_valid;
  logic       [MaxLevels-1:0][ DimW-1:0] level_width;
  logic       [MaxLevels-1:0][ DimW-1:0] level_height;
  logic       [MaxLevels-1:0][AddrW-1:0] pyr_offset;
  logic       [MaxLevels-1:0][AddrW-1:0] pyr_size;
  logic       [MaxLevels-1:0][AddrW-1:0] flow_offset;
  logic       [MaxLevels-1:0][AddrW-1:0] flow_size;
  logic       [MaxLevels-1:0][AddrW-1:0] record_size;
  logic       [      AddrW:0]            prev_size;
  logic       [      AddrW:0]            new_size;
  logic       [      AddrW:0]            out_flow_size;

  sgof_seq_geom #(
      .MAX_WIDTH (MAX_WIDTH),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_geom (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (geom_start_q),
      .desc_i         (desc_q),
      .done_o         (geom_done),
      .valid_o        (geom_valid),
      .level_width_o  (level_width),
      .level_height_o (level_height),
      .pyr_offset_o   (pyr_offset),
      .pyr_size_o     (pyr_size),
      .flow_offset_o  (flow_offset),
      .flow_size_o    (flow_size),
      .record_size_o  (record_size),
      .prev_size_o    (prev_size),
      .new_size_o     (new_size),
      .out_flow_size_o(out_flow_size)
  );

  // ---------------------------------------------------------------------------
  // Pass schedule
  // ---------------------------------------------------------------------------
  pass_kind_e              kind_q;
  pass_kind_e              kind_d;
  logic       [LevelW-1:0] level_q;
  logic       [LevelW-1:0] level_d;
  logic       [ IterW-1:0] remaining_q;
  logic       [ IterW-1:0] remaining_d;
  logic       [ IterW-1:0] iter_base_q;
  logic       [ IterW-1:0] iter_base_d;
  logic                    last_pass;
  logic       [       3:0] active_stages;
  logic       [LevelW-1:0] coarse_level;
  logic                    has_coarse;

  assign last_pass     = (remaining_q <= IterW'(NUM_STAGES));
  assign active_stages = last_pass ? 4'(remaining_q) : 4'(NUM_STAGES);
  assign coarse_level  = level_q + 1'b1;
  assign has_coarse    = (kind_q != PassPyr) && (level_q != LevelW'(TopLevel));

  // ---------------------------------------------------------------------------
  // Regions of the current level
  // ---------------------------------------------------------------------------
  function automatic logic [AddrW-1:0] round16(input logic [DimW+3:0] value);
    logic [DimW+3:0] rounded;
    rounded = (value + (DimW + 4)'(4'hF)) & ~(DimW + 4)'(4'hF);
    return AddrW'(rounded);
  endfunction

  function automatic region_t image_region(
      input logic [AddrW-1:0] frame_base, input logic [AddrW-1:0] frame_stride,
      input logic [AddrW:0] frame_size, input logic [AddrW-1:0] pyr_base, input logic [LevelW-1:0] level);
    region_t area;
    if (level == '0) begin
      area.base   = frame_base;
      area.offset = '0;
      area.stride = frame_stride;
      area.size   = frame_size;
    end else begin
      area.base   = pyr_base;
      area.offset = pyr_offset[level];
      area.stride = round16((DimW + 4)'({level_width[level], 1'b0}));
      area.size   = (AddrW + 1)'(pyr_size[level]);
    end
    area.row_len = level_width[level];
    area.rows    = level_height[level];
    area.esize   = (level == '0) ? Elem1 : Elem2;
    return area;
  endfunction

  function automatic region_t flow_region(input logic [LevelW-1:0] level);
    region_t area;
    if (level == '0) begin
      area.base   = desc_q.flow_base;
      area.offset = '0;
      area.stride = desc_q.flow_stride;
      area.size   = out_flow_size;
    end else begin
      area.base   = desc_q.work_base;
      area.offset = flow_offset[level];
      area.stride = round16((DimW + 4)'({level_width[level], 2'b00}));
      area.size   = (AddrW + 1)'(flow_size[level]);
    end
    area.row_len = level_width[level];
    area.rows    = level_height[level];
    area.esize   = Elem4;
    return area;
  endfunction

  function automatic region_t record_region(input logic [LevelW-1:0] level);
    region_t area;
    area.base    = desc_q.work_base;
    area.offset  = '0;
    area.stride  = round16({1'b0, level_width[level], 3'b000});
    area.size    = (AddrW + 1)'(record_size[level]);
    area.row_len = level_width[level];
    area.rows    = level_height[level];
    area.esize   = Elem8;
    return area;
  endfunction

  region_t             region    [NumCh];
  logic    [NumCh-1:0] ch_used;
  region_t             i1_region;
  region_t             i2_region;

  always_comb begin
    i1_region =
        image_region(desc_q.prev_base, desc_q.prev_stride, prev_size, desc_q.prev_pyr_base, level_q);
    i2_region =
        image_region(desc_q.new_base, desc_q.new_stride, new_size, desc_q.new_pyr_base, level_q);

    for (int unsigned c = 0; c < NumCh; c++) begin
      region[c] = '0;
    end
    ch_used = '0;

    case (kind_q)
      PassPyr: begin
        region[ChRead0]   = i2_region;
        region[ChWrite0]  = image_region('0, '0, '0, desc_q.new_pyr_base, LevelW'(1));
        region[ChWrite1]  = image_region('0, '0, '0, desc_q.new_pyr_base, LevelW'(2));
        region[ChWrite2]  = image_region('0, '0, '0, desc_q.new_pyr_base, LevelW'(3));
        ch_used[ChRead0]  = 1'b1;
        ch_used[ChWrite0] = 1'b1;
        ch_used[ChWrite1] = (PYR_LEVELS > 2);
        ch_used[ChWrite2] = (PYR_LEVELS > 3);
      end
      PassFirst: begin
        region[ChRead0]   = i1_region;
        region[ChRead1]   = flow_region(coarse_level);
        region[ChFill]    = i2_region;
        region[ChWrite0]  = flow_region(level_q);
        region[ChWrite1]  = record_region(level_q);
        ch_used[ChRead0]  = 1'b1;
        ch_used[ChRead1]  = has_coarse;
        ch_used[ChFill]   = 1'b1;
        ch_used[ChWrite0] = 1'b1;
        ch_used[ChWrite1] = !last_pass;
      end
      PassLater: begin
        region[ChRead0]   = flow_region(level_q);
        region[ChRead1]   = record_region(level_q);
        region[ChWrite0]  = flow_region(level_q);
        ch_used[ChRead0]  = 1'b1;
        ch_used[ChRead1]  = 1'b1;
        ch_used[ChWrite0] = 1'b1;
      end
      PassNone: ;
      default:  ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  // Setup adds the level offsets, Window adds the region sizes.
  dma_cmd_t  [NumCh-1:0] cmd_q;
  logic      [  AddrW:0] size_q      [NumCh];
  logic      [NumCh-1:0] used_q;
  logic      [NumCh-1:0] cmd_valid_q;
  logic      [NumCh-1:0] cmd_valid_d;
  logic      [NumCh-1:0] done_wait_q;
  logic      [NumCh-1:0] done_wait_d;
  logic      [NumCh-1:0] cmd_ready;
  logic      [NumCh-1:0] cmd_done;
  logic      [AddrW-1:0] i2_base_q;
  logic      [AddrW-1:0] i2_stride_q;
  logic                  start_q;
  logic                  start_d;
  logic                  pass_end;
  pass_cfg_t             cfg_q;
  pass_cfg_t             cfg_d;
  pass_cfg_t             cfg_next;

  assign cmd_ready = {
    fill_cmd.ready, wr2_cmd.ready, wr1_cmd.ready, wr0_cmd.ready, rd1_cmd.ready, rd0_cmd.ready
  };
  assign cmd_done  = {fill_cmd.done, wr2_cmd.done, wr1_cmd.done, wr0_cmd.done,
                      rd1_cmd.done, rd0_cmd.done} & DoneMask;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCh; c++) begin
        cmd_q[c]  <= '0;
        size_q[c] <= '0;
      end
      used_q      <= '0;
      i2_base_q   <= '0;
      i2_stride_q <= '0;
    end else if (state_q == SeqSetup) begin
      for (int unsigned c = 0; c < NumCh; c++) begin
        cmd_q[c].base    <= region[c].base + region[c].offset;
        cmd_q[c].stride  <= region[c].stride;
        cmd_q[c].row_len <= region[c].row_len;
        cmd_q[c].rows    <= region[c].rows;
        cmd_q[c].esize   <= region[c].esize;
        size_q[c]        <= region[c].size;
      end
      used_q      <= ch_used;
      i2_base_q   <= i2_region.base + i2_region.offset;
      i2_stride_q <= i2_region.stride;
    end else if (state_q == SeqWindow) begin
      for (int unsigned c = 0; c < NumCh; c++) begin
        cmd_q[c].win_lo <= cmd_q[c].base;
        cmd_q[c].win_hi <= {1'b0, cmd_q[c].base} + size_q[c];
      end
    end
  end

  always_comb begin
    cfg_next        = '0;
    cfg_next.kind   = kind_q;
    cfg_next.level  = level_q;
    cfg_next.width  = level_width[level_q];
    cfg_next.height = level_height[level_q];
    cfg_next.alpha2 = desc_q.alpha2;
    if (kind_q == PassPyr) begin
      cfg_next.pyr_builds = 3'(PYR_LEVELS - 1);
    end else begin
      cfg_next.has_coarse    = has_coarse;
      cfg_next.coarse_width  = has_coarse ? level_width[coarse_level] : '0;
      cfg_next.coarse_height = has_coarse ? level_height[coarse_level] : '0;
      cfg_next.active_stages = active_stages;
      cfg_next.write_records = (kind_q == PassFirst) && !last_pass;
      cfg_next.iter_base     = iter_base_q;
      cfg_next.i2_base       = i2_base_q;
      cfg_next.i2_stride     = i2_stride_q;
    end
  end

  assign pass_end = (state_q == SeqRun) && !start_q && (cmd_valid_q == '0) && (done_wait_q == '0);

  // ---------------------------------------------------------------------------
  // Failure detection
  // ---------------------------------------------------------------------------
  logic                 open_to_fail;
  logic                 abort_now;
  logic                 error_now;
  logic                 fail_now;
  logic                 fail_taken_q;
  logic                 abort_taken_q;
  dma_err_e             err_kind_q;
  logic     [AddrW-1:0] err_addr_q;

  // The register unit may send an abort after this unit has completed the
  // job, which is then ignored. The register unit sets the result itself.
  // The schedule turns to the drain a cycle after a failure, so the job
  // stays busy in that cycle whatever state it has reached.
  assign busy         = ((state_q != SeqIdle) && (state_q != SeqComplete)) || fail_taken_q;
  assign open_to_fail = busy && !failed_q && !fail_taken_q;
  assign abort_now    = job.abort_req && (start_in_q || open_to_fail);
  assign error_now    = dma_ctl.err_valid && open_to_fail;
  assign fail_now     = abort_now || error_now;

  // The schedule, the result and the failing address follow a failure a
  // cycle later from these registers, which load every cycle to keep the
  // inputs off a wide enable. Stop, the failure report, the commands and the
  // pass start follow it at once.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_taken_q  <= 1'b0;
      abort_taken_q <= 1'b0;
      err_kind_q    <= DmaErrNone;
      err_addr_q    <= '0;
    end else begin
      fail_taken_q  <= fail_now;
      abort_taken_q <= abort_now;
      err_kind_q    <= dma_ctl.err_kind;
      err_addr_q    <= dma_ctl.err_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  // Next state. The schedule is formed first and kept in state_next for the
  // output decodes, and a failure taken in the cycle before turns it to the
  // drain.
  always_comb begin
    state_d      = state_q;
    failed_d     = failed_q;
    result_d     = result_q;
    fail_addr_d  = fail_addr_q;
    cycles_d     = cycles_q;
    kind_d       = kind_q;
    level_d      = level_q;
    remaining_d  = remaining_q;
    iter_base_d  = iter_base_q;
    cfg_d        = cfg_q;
    geom_start_d = (state_q == SeqIdle) && start_in_q;
    start_d      = 1'b0;
    cmd_valid_d  = cmd_valid_q & ~cmd_ready;
    done_wait_d  = done_wait_q & ~cmd_done;

    // Starts at four, because the job counts from the start cycle of the
    // register unit, one cycle before this one, to the completion cycle there,
    // one cycle after the record leaves here.
    if (start_in_q) begin
      cycles_d = CycleW'(3'd4);
    end else if (state_q != SeqIdle) begin
      cycles_d = cycles_q + 1'b1;
    end

    // Schedule. The descriptor register takes the new shadow copy in the
    // start cycle, so the check starts in the next one.
    case (state_q)
      SeqIdle: begin
        if (start_in_q) begin
          state_d     = SeqGeom;
          failed_d    = 1'b0;
          result_d    = ResDone;
          fail_addr_d = '0;
        end
      end

      SeqGeom: begin
        if (geom_done && !geom_start_q) begin
          if (!geom_valid) begin
            state_d = SeqInvalid;
          end else if (PYR_LEVELS > 1) begin
            state_d = SeqSetup;
            kind_d  = PassPyr;
            level_d = '0;
          end else if (desc_q.pyr_only) begin
            state_d = SeqComplete;
          end else begin
            state_d     = SeqSetup;
            kind_d      = PassFirst;
            level_d     = LevelW'(TopLevel);
            remaining_d = desc_q.iters[TopLevel];
            iter_base_d = '0;
          end
        end
      end

      SeqInvalid: begin
        state_d  = SeqComplete;
        failed_d = 1'b1;
        result_d = ResInvalid;
      end

      SeqSetup: state_d = SeqWindow;

      SeqWindow: begin
        state_d     = SeqRun;
        start_d     = 1'b1;
        cmd_valid_d = used_q;
        done_wait_d = used_q & DoneMask;
      end

      SeqRun: begin
        if (pass_end) begin
          cfg_d.kind = PassNone;
          if (kind_q == PassPyr) begin
            if (desc_q.pyr_only) begin
              state_d = SeqComplete;
            end else begin
              state_d     = SeqSetup;
              kind_d      = PassFirst;
              level_d     = LevelW'(TopLevel);
              remaining_d = desc_q.iters[TopLevel];
              iter_base_d = '0;
            end
          end else if (!last_pass) begin
            state_d     = SeqSetup;
            kind_d      = PassLater;
            remaining_d = remaining_q - IterW'(NUM_STAGES);
            iter_base_d = iter_base_q + IterW'(NUM_STAGES);
          end else if (level_q == '0) begin
            state_d = SeqComplete;
          end else begin
            state_d     = SeqSetup;
            kind_d      = PassFirst;
            level_d     = level_q - 1'b1;
            remaining_d = desc_q.iters[level_q-1'b1];
            iter_base_d = '0;
          end
        end
      end

      // A burst issued in the cycle before stop may not show in idle yet,
      // and idle is registered, so it is sampled from the third stop cycle
      // on.
      SeqStop:   state_d = SeqSettle;
      SeqSettle: state_d = SeqDrain;

      // The datapath still holds beats during the drain, so the pass
      // kind and its routing stay until the flush has cleared them.
      SeqDrain: begin
        if (idle_q) begin
          state_d = SeqFlush;
        end
      end

      SeqFlush: begin
        state_d    = SeqComplete;
        cfg_d.kind = PassNone;
      end

      SeqComplete: begin
        state_d = SeqIdle;
        kind_d  = PassNone;
      end

      default: state_d = SeqIdle;
    endcase
    state_next = state_d;

    if (fail_taken_q) begin
      state_d  = SeqStop;
      failed_d = 1'b1;
      if (abort_taken_q) begin
        result_d    = ResAborted;
        fail_addr_d = '0;
      end else begin
        result_d    = (err_kind_q == DmaErrWindow) ? ResWinErr : ResBusErr;
        fail_addr_d = err_addr_q;
      end
    end

    // No pass is launched after a failure. The DMA refuses commands under
    // stop, so a command not yet taken is withdrawn rather than held. The
    // schedule registers are set again at the next job.
    if (fail_now || fail_taken_q) begin
      start_d     = 1'b0;
      cmd_valid_d = '0;
    end

    // The next pass configuration is loaded only with the pass start, so a
    // start that a failure cancels leaves the configuration as it was
    if (start_d) begin
      cfg_d = cfg_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= SeqIdle;
      geom_start_q <= 1'b0;
      failed_q     <= 1'b0;
      result_q     <= ResDone;
      fail_addr_q  <= '0;
      cycles_q     <= '0;
      kind_q       <= PassNone;
      level_q      <= '0;
      remaining_q  <= '0;
      iter_base_q  <= '0;
      start_q      <= 1'b0;
      cmd_valid_q  <= '0;
      done_wait_q  <= '0;
      cfg_q        <= '0;
    end else begin
      state_q      <= state_d;
      geom_start_q <= geom_start_d;
      failed_q     <= failed_d;
      result_q     <= result_d;
      fail_addr_q  <= fail_addr_d;
      cycles_q     <= cycles_d;
      kind_q       <= kind_d;
      level_q      <= level_d;
      remaining_q  <= remaining_d;
      iter_base_q  <= iter_base_d;
      start_q      <= start_d;
      cmd_valid_q  <= cmd_valid_d;
      done_wait_q  <= done_wait_d;
      cfg_q        <= cfg_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The state decodes leave from flops loaded from the next state, so they
  // keep the cycle of the decode. The record leaves a cycle after the
  // complete state instead, because a failure in the cycle that enters it
  // turns the job to the drain, and it must not wait on the failure inputs.
  logic fail_q;
  logic cpl_valid_q;
  logic flush_q;
  logic stop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_q      <= 1'b0;
      cpl_valid_q <= 1'b0;
      flush_q     <= 1'b0;
      stop_q      <= 1'b0;
    end else begin
      fail_q <= error_now || (state_next == SeqInvalid);
      cpl_valid_q <= (state_q == SeqComplete) && !fail_taken_q;
      flush_q <= (state_next == SeqFlush);
      stop_q      <= fail_now || fail_taken_q || (state_next == SeqStop) || (state_next == SeqSettle)
          || (state_next == SeqDrain) || (state_next == SeqFlush);
    end
  end

  assign job.fail          = fail_q;
  assign job.cpl_valid     = cpl_valid_q;
  assign job.cpl.tag       = desc_q.tag;
  assign job.cpl.result    = result_q;
  assign job.cpl.fail_addr = fail_addr_q;
  assign job.cpl.cycles    = cycles_q;

  assign pass.start        = start_q;
  assign pass.flush        = flush_q;
  assign pass.cfg          = cfg_q;

  assign dma_ctl.stop      = stop_q;

  assign rd0_cmd.valid     = cmd_valid_q[ChRead0];
  assign rd0_cmd.cmd       = cmd_q[ChRead0];
  assign rd1_cmd.valid     = cmd_valid_q[ChRead1];
  assign rd1_cmd.cmd       = cmd_q[ChRead1];
  assign wr0_cmd.valid     = cmd_valid_q[ChWrite0];
  assign wr0_cmd.cmd       = cmd_q[ChWrite0];
  assign wr1_cmd.valid     = cmd_valid_q[ChWrite1];
  assign wr1_cmd.cmd       = cmd_q[ChWrite1];
  assign wr2_cmd.valid     = cmd_valid_q[ChWrite2];
  assign wr2_cmd.cmd       = cmd_q[ChWrite2];
  assign fill_cmd.valid    = cmd_valid_q[ChFill];
  assign fill_cmd.cmd      = cmd_q[ChFill];

endmodule
