// =============================================================================
// sgof_ctrl_tb.sv : registers and sequencer testbench
// =============================================================================

module sgof_ctrl_tb
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
);

  localparam int unsigned NumCh = 6;
  localparam int unsigned ChFill = 5;
  localparam longint Top = 64'h1_0000_0000;
  localparam int unsigned L = PYR_LEVELS;
  localparam int unsigned Ns = NUM_STAGES;
  localparam logic [5:0] DoneMask = 6'b011111;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cyc;
  longint watchdog_limit;

  initial begin
    clk = 1'b0;
    cyc = 0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  always @(negedge clk) begin
    if (cyc > watchdog_limit) begin
      $fatal(1, "watchdog: no finish after %0d cycles", watchdog_limit);
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  sgof_job_if job ();
  sgof_pass_if pass ();
  sgof_dma_ctl_if dma_ctl ();
  sgof_dma_cmd_if rd0_cmd ();
  sgof_dma_cmd_if rd1_cmd ();
  sgof_dma_cmd_if wr0_cmd ();
  sgof_dma_cmd_if wr1_cmd ();
  sgof_dma_cmd_if wr2_cmd ();
  sgof_dma_cmd_if fill_cmd ();

  sgof_regs #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_regs (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .paddr_i  (paddr),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (3'b000),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .job      (job),
      .irq_o    (irq)
  );

  sgof_seq #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_seq (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .job     (job),
      .pass    (pass),
      .dma_ctl (dma_ctl),
      .rd0_cmd (rd0_cmd),
      .rd1_cmd (rd1_cmd),
      .wr0_cmd (wr0_cmd),
      .wr1_cmd (wr1_cmd),
      .wr2_cmd (wr2_cmd),
      .fill_cmd(fill_cmd)
  );

  logic               random_ready;
  logic               block_ready;
  int unsigned        done_delay_max;
  logic               hold_last_pass;
  logic               hold_done;
  int unsigned        drain_cycles;
  logic               err_inject;
  dma_err_e           err_kind;
  logic        [31:0] err_addr;

  sgof_ctrl_dma_model u_dma (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctl             (dma_ctl),
      .rd0_cmd         (rd0_cmd),
      .rd1_cmd         (rd1_cmd),
      .wr0_cmd         (wr0_cmd),
      .wr1_cmd         (wr1_cmd),
      .wr2_cmd         (wr2_cmd),
      .fill_cmd        (fill_cmd),
      .random_ready_i  (random_ready),
      .block_ready_i   (block_ready),
      .done_delay_max_i(done_delay_max),
      .hold_done_i     (hold_done),
      .drain_cycles_i  (drain_cycles),
      .err_inject_i    (err_inject),
      .err_kind_i      (err_kind),
      .err_addr_i      (err_addr)
  );

  logic     [NumCh-1:0] cmd_valid;
  logic     [NumCh-1:0] cmd_ready;
  logic     [NumCh-1:0] cmd_done;
  dma_cmd_t             cmd_word  [NumCh];

  assign cmd_valid = {
    fill_cmd.valid, wr2_cmd.valid, wr1_cmd.valid, wr0_cmd.valid, rd1_cmd.valid, rd0_cmd.valid
  };
  assign cmd_ready = {
    fill_cmd.ready, wr2_cmd.ready, wr1_cmd.ready, wr0_cmd.ready, rd1_cmd.ready, rd0_cmd.ready
  };
  assign cmd_done = {fill_cmd.done, wr2_cmd.done, wr1_cmd.done, wr0_cmd.done, rd1_cmd.done, rd0_cmd.done};
  assign cmd_word[0] = rd0_cmd.cmd;
  assign cmd_word[1] = rd1_cmd.cmd;
  assign cmd_word[2] = wr0_cmd.cmd;
  assign cmd_word[3] = wr1_cmd.cmd;
  assign cmd_word[4] = wr2_cmd.cmd;
  assign cmd_word[5] = fill_cmd.cmd;

  // ===========================================================================
  // Expected layout and schedule, from the datasheet rules
  // ===========================================================================
  typedef struct packed {
    pass_cfg_t            cfg;
    logic [NumCh-1:0]     used;
    dma_cmd_t [NumCh-1:0] cmd;
  } exp_pass_t;

  function automatic longint r16(longint value);
    /* verilator no_inline_task */
    return ((value + 15) >> 4) << 4;
  endfunction

  function automatic longint lw(desc_t d, int level);
    /* verilator no_inline_task */
    return (longint'(d.width) + (64'd1 << level) - 1) >> level;
  endfunction

  function automatic longint lh(desc_t d, int level);
    /* verilator no_inline_task */
    return (longint'(d.height) + (64'd1 << level) - 1) >> level;
  endfunction

  function automatic longint pyr_off(desc_t d, int level);
    /* verilator no_inline_task */
    longint sum = 0;
    for (int k = 1; k < level; k++) sum += r16(2 * lw(d, k)) * lh(d, k);
    return sum;
  endfunction

  function automatic longint wflow_off(desc_t d, int level);
    /* verilator no_inline_task */
    longint sum = r16(8 * lw(d, 0)) * lh(d, 0);
    for (int k = 1; k < level; k++) sum += r16(4 * lw(d, k)) * lh(d, k);
    return sum;
  endfunction

  function automatic dma_cmd_t region(longint base, longint stride, longint w, longint h, elem_size_e esize);
    /* verilator no_inline_task */
    dma_cmd_t c;
    longint   hi;
    hi        = base + stride * h;
    c.base    = base[31:0];
    c.stride  = stride[31:0];
    c.row_len = w[DimW-1:0];
    c.rows    = h[DimW-1:0];
    c.esize   = esize;
    c.win_lo  = base[31:0];
    c.win_hi  = hi[32:0];
    return c;
  endfunction

  function automatic dma_cmd_t image_cmd(desc_t d, bit is_new, int level);
    /* verilator no_inline_task */
    if (level == 0) begin
      return is_new ? region(d.new_base, d.new_stride, lw(d, 0), lh(d, 0), Elem1) :
          region(d.prev_base, d.prev_stride, lw(d, 0), lh(d, 0), Elem1);
    end
    return region(
        (is_new ? longint'(d.new_pyr_base) : longint'(d.prev_pyr_base)) + pyr_off(
            d, level
        ),
        r16(
            2 * lw(d, level)
        ),
        lw(
            d, level
        ),
        lh(
            d, level
        ),
        Elem2
    );
  endfunction

  function automatic dma_cmd_t flow_cmd(desc_t d, int level);
    /* verilator no_inline_task */
    if (level == 0) return region(d.flow_base, d.flow_stride, lw(d, 0), lh(d, 0), Elem4);
    return region(
        longint'(d.work_base) + wflow_off(d, level), r16(4 * lw(d, level)), lw(d, level), lh(d, level), Elem4
    );
  endfunction

  function automatic dma_cmd_t record_cmd(desc_t d, int level);
    /* verilator no_inline_task */
    return region(d.work_base, r16(8 * lw(d, level)), lw(d, level), lh(d, level), Elem8);
  endfunction

  function automatic bit fits(longint base, longint size);
    /* verilator no_inline_task */
    return base + size <= Top;
  endfunction

  function automatic bit desc_valid(desc_t d);
    /* verilator no_inline_task */
    longint w = d.width;
    longint h = d.height;
    if (w > MAX_WIDTH || h > 4095) return 0;
    if (lw(d, L - 1) < 16 || lh(d, L - 1) < 16) return 0;
    if (d.new_base % 16 != 0 || d.new_stride % 16 != 0 || d.new_pyr_base % 16 != 0) return 0;
    if (d.new_stride < w) return 0;
    if (!fits(d.new_base, longint'(d.new_stride) * h)) return 0;
    if (!fits(d.new_pyr_base, pyr_off(d, L))) return 0;
    if (d.pyr_only) return 1;
    for (int l = 0; l < L; l++) begin
      if (d.iters[l] < 1 || d.iters[l] > 64) return 0;
    end
    if (d.prev_base % 16 != 0 || d.prev_stride % 16 != 0 || d.prev_pyr_base % 16 != 0) return 0;
    if (d.flow_base % 16 != 0 || d.flow_stride % 16 != 0 || d.work_base % 16 != 0) return 0;
    if (d.prev_stride < w || d.flow_stride < 4 * w) return 0;
    if (!fits(d.prev_base, longint'(d.prev_stride) * h)) return 0;
    if (!fits(d.flow_base, longint'(d.flow_stride) * h)) return 0;
    if (!fits(d.prev_pyr_base, pyr_off(d, L))) return 0;
    if (!fits(d.work_base, wflow_off(d, L))) return 0;
    return 1;
  endfunction

  function automatic void expect_passes(desc_t d, ref exp_pass_t q[$]);
    /* verilator no_inline_task */
    exp_pass_t p;
    q.delete();
    if (L > 1) begin
      p                = '0;
      p.cfg.kind       = PassPyr;
      p.cfg.width      = DimW'(lw(d, 0));
      p.cfg.height     = DimW'(lh(d, 0));
      p.cfg.pyr_builds = 3'(L - 1);
      p.used[0]        = 1'b1;
      p.cmd[0]         = image_cmd(d, 1, 0);
      for (int k = 1; k < L; k++) begin
        p.used[1+k] = 1'b1;
        p.cmd[1+k]  = image_cmd(d, 1, k);
      end
      q.push_back(p);
    end
    if (d.pyr_only) return;
    for (int l = L - 1; l >= 0; l--) begin
      int n = d.iters[l];
      int count = (n + Ns - 1) / Ns;
      for (int i = 0; i < count; i++) begin
        p                   = '0;
        p.cfg.kind          = (i == 0) ? PassFirst : PassLater;
        p.cfg.level         = LevelW'(l);
        p.cfg.width         = DimW'(lw(d, l));
        p.cfg.height        = DimW'(lh(d, l));
        p.cfg.has_coarse    = (l < L - 1);
        p.cfg.coarse_width  = (l < L - 1) ? DimW'(lw(d, l + 1)) : '0;
        p.cfg.coarse_height = (l < L - 1) ? DimW'(lh(d, l + 1)) : '0;
        p.cfg.active_stages = 4'((i == count - 1) ? n - (count - 1) * Ns : Ns);
        p.cfg.write_records = (i == 0) && (count > 1);
        p.cfg.iter_base     = IterW'(i * Ns);
        p.cfg.alpha2        = (d.alpha2 == 0) ? 24'd1 : d.alpha2;
        p.cfg.i2_base       = image_cmd(d, 1, l).base;
        p.cfg.i2_stride     = image_cmd(d, 1, l).stride;
        if (i == 0) begin
          p.used[0] = 1'b1;
          p.cmd[0]  = image_cmd(d, 0, l);
          if (l < L - 1) begin
            p.used[1] = 1'b1;
            p.cmd[1]  = flow_cmd(d, l + 1);
          end
          p.used[ChFill] = 1'b1;
          p.cmd[ChFill]  = image_cmd(d, 1, l);
          p.used[2]      = 1'b1;
          p.cmd[2]       = flow_cmd(d, l);
          if (count > 1) begin
            p.used[3] = 1'b1;
            p.cmd[3]  = record_cmd(d, l);
          end
        end else begin
          p.used[0] = 1'b1;
          p.cmd[0]  = flow_cmd(d, l);
          p.used[1] = 1'b1;
          p.cmd[1]  = record_cmd(d, l);
          p.used[2] = 1'b1;
          p.cmd[2]  = flow_cmd(d, l);
        end
        q.push_back(p);
      end
    end
  endfunction

  function automatic bit cfg_matches(pass_cfg_t got, pass_cfg_t want);
    /* verilator no_inline_task */
    if (got.kind != want.kind || got.level != want.level) return 0;
    if (got.width != want.width || got.height != want.height) return 0;
    if (want.kind == PassPyr) return got.pyr_builds == want.pyr_builds;
    if (got.has_coarse != want.has_coarse) return 0;
    if (want.has_coarse && (got.coarse_width != want.coarse_width || got.coarse_height != want.coarse_height))
      return 0;
    return got.active_stages == want.active_stages && got.write_records == want.write_records
        && got.iter_base == want.iter_base && got.alpha2 == want.alpha2
        && got.i2_base == want.i2_base && got.i2_stride == want.i2_stride;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================
  // tb_queue mirrors the descriptor queue: pushes the design accepted, popped
  // at every start and emptied at every failure latch. Job events are taken
  // in the cycles the interface datasheet gives them: the start and the
  // record where the register unit takes them, an abort in its write cycle
  // and an error two cycles after the DMA reports it, when the register unit
  // latches it.
  desc_t             tb_queue        [$];
  cpl_t              cpl_log         [$];
  exp_pass_t         exp_q           [$];
  desc_t             cur_desc;
  bit                job_open;
  longint            take_cyc;
  longint            cpl_cyc;
  longint            seq_cpl_cyc;
  longint            fail_cyc;
  longint            abort_cyc;
  int                pass_idx;
  bit                pass_open;
  logic       [ 5:0] cmd_seen;
  logic       [ 5:0] done_seen;
  int                cmds_in_job;
  int                total_cmds;
  int                total_passes;
  int                top_windows;
  int                jobs_done;
  result_e           exp_result;
  logic       [31:0] exp_fail_addr;
  bit                failed;
  bit                failed_before;
  bit                fail_seen;
  int                flushes;
  bit                stop_idle_seen;
  bit                stop_seen;
  pass_kind_e        prev_kind;
  bit                last_pass_ready;

  // Reports of the sequencer, two cycles deep, to order them by latch cycle
  bit                report_seen     [2];
  bit                report_error    [2];
  dma_err_e          report_kind     [2];
  logic       [31:0] report_addr     [2];
  bit                err_inject_last;

  longint            take_log        [$];
  longint            cpl_cycle_log   [$];

  logic              record_valid;
  cpl_t              record;
  logic              engine_busy;

  assign record_valid = u_regs.record_valid_q;
  assign record       = u_regs.record;
  assign engine_busy  = u_regs.job_active;

  initial begin
    hold_done       = 0;
    last_pass_ready = 0;
    job_open        = 0;
    take_cyc        = -1;
    cpl_cyc         = -1;
    seq_cpl_cyc     = -1;
    fail_cyc        = -1;
    abort_cyc       = -1;
    total_cmds      = 0;
    total_passes    = 0;
    top_windows     = 0;
    jobs_done       = 0;
    prev_kind       = PassNone;
    report_seen     = '{0, 0};
    err_inject_last = 0;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      // Job start
      if (job.start) begin
        if (job_open) $fatal(1, "start while a job is open");
        if (tb_queue.size() == 0) $fatal(1, "start with an empty queue");
        cur_desc = tb_queue.pop_front();
        take_log.push_back(cyc);
        job_open       = 1;
        take_cyc       = cyc;
        pass_idx       = 0;
        pass_open      = 0;
        cmds_in_job    = 0;
        failed         = 0;
        fail_seen      = 0;
        flushes        = 0;
        stop_idle_seen = 0;
        stop_seen      = 0;
        exp_result     = desc_valid(cur_desc) ? ResDone : ResInvalid;
        exp_fail_addr  = '0;
        expect_passes(cur_desc, exp_q);
      end

      // A pass start leaves the sequencer from a flop, so one in the cycle of a
      // failure was launched before the failure was seen
      failed_before = failed;

      // Failures, in datasheet order: abort before an error of the same
      // latch cycle. Both are taken here one cycle after their latch.
      if (job.abort_req) begin
        if (!job_open) $fatal(1, "abort pulse with no job");
        abort_cyc = cyc - 1;
        if (!failed) begin
          failed        = 1;
          exp_result    = ResAborted;
          exp_fail_addr = '0;
        end
      end
      if (report_seen[1]) begin
        fail_cyc = cyc - 1;
        if (!failed) begin
          if (report_error[1]) begin
            exp_result    = (report_kind[1] == DmaErrWindow) ? ResWinErr : ResBusErr;
            exp_fail_addr = report_addr[1];
          end else begin
            if (exp_result != ResInvalid) $fatal(1, "fail pulse for a valid descriptor");
            if (pass_idx != 0 || cmds_in_job != 0) $fatal(1, "invalid job issued traffic");
          end
          failed = 1;
        end
      end
      if (report_seen[1] || job.abort_req) tb_queue.delete();

      report_seen[1]  = report_seen[0];
      report_error[1] = report_error[0];
      report_kind[1]  = report_kind[0];
      report_addr[1]  = report_addr[0];
      report_seen[0]  = job.fail;
      report_error[0] = err_inject_last;
      report_kind[0]  = err_kind;
      report_addr[0]  = err_addr;
      if (job.fail) begin
        if (!job_open) $fatal(1, "fail pulse with no job");
        fail_seen = 1;
      end
      err_inject_last = err_inject;

      // Pass start
      if (pass.start) begin
        if (!job_open || failed_before) $fatal(1, "pass start outside a running job");
        if (prev_kind != PassNone) $fatal(1, "cfg.kind not PassNone before a pass start");
        if (pass_open) $fatal(1, "pass %0d started before the previous one ended", pass_idx);
        if (pass_idx >= exp_q.size()) $fatal(1, "more passes than expected (%0d)", exp_q.size());
        if (!cfg_matches(pass.cfg, exp_q[pass_idx].cfg)) begin
          $fatal(1, "pass %0d cfg mismatch: got kind %0d level %0d stages %0d base %0d", pass_idx,
                 pass.cfg.kind, pass.cfg.level, pass.cfg.active_stages, pass.cfg.iter_base);
        end
        pass_open = 1;
        cmd_seen  = '0;
        done_seen = '0;
        pass_idx++;
        total_passes++;
      end

      // Commands and their completion
      for (int c = 0; c < NumCh; c++) begin
        if (cmd_valid[c] && cmd_ready[c]) begin
          if (!pass_open) $fatal(1, "command on channel %0d outside a pass", c);
          if (cmd_seen[c]) $fatal(1, "second command on channel %0d in one pass", c);
          if (!exp_q[pass_idx-1].used[c]) $fatal(1, "pass %0d: unexpected channel %0d", pass_idx - 1, c);
          if (cmd_word[c] != exp_q[pass_idx-1].cmd[c]) begin
            $fatal(1, "pass %0d channel %0d: got base %h win %h, want base %h win %h", pass_idx - 1, c,
                   cmd_word[c].base, cmd_word[c].win_hi, exp_q[pass_idx-1].cmd[c].base,
                   exp_q[pass_idx-1].cmd[c].win_hi);
          end
          if (cmd_word[c].win_hi == 33'h1_0000_0000) top_windows++;
          cmd_seen[c] = 1'b1;
          cmds_in_job++;
          total_cmds++;
        end
        if (cmd_done[c] && c != ChFill) done_seen[c] = 1'b1;
      end
      if (pass_open && cmd_seen == exp_q[pass_idx-1].used
          && (done_seen & DoneMask) == (exp_q[pass_idx-1].used & DoneMask)) begin
        pass_open = 0;
      end

      // Drain and flush
      if (dma_ctl.stop) stop_seen = 1;
      if (dma_ctl.stop && dma_ctl.idle) stop_idle_seen = 1;
      if (pass.flush) begin
        if (!failed) $fatal(1, "flush in a job that did not fail");
        if (!stop_idle_seen) $fatal(1, "flush before the DMA was idle under stop");
        flushes++;
      end

      // Record of the sequencer, a cycle ahead of the register unit
      if (job.cpl_valid) seq_cpl_cyc = cyc;

      // Completion record as the register unit writes it
      if (record_valid) begin
        if (!job_open) $fatal(1, "completion with no job");
        if (engine_busy) $fatal(1, "busy in the completion cycle");
        if (seq_cpl_cyc != cyc - 1)
          $fatal(1, "record taken %0d cycles after the sequencer", cyc - seq_cpl_cyc);
        if (record.cycles != 32'(cyc - take_cyc + 1)) begin
          $fatal(1, "cycle count %0d, expected %0d", record.cycles, cyc - take_cyc + 1);
        end
        if (record.tag != cur_desc.tag) $fatal(1, "tag %h, expected %h", record.tag, cur_desc.tag);
        if (record.result != exp_result) begin
          $fatal(1, "result %0d, expected %0d", record.result, exp_result);
        end
        if (record.fail_addr != exp_fail_addr) $fatal(1, "failing address %h", record.fail_addr);
        unique case (exp_result)
          ResDone: begin
            if (pass_idx != exp_q.size() || pass_open) $fatal(1, "job done after %0d passes", pass_idx);
            if (flushes != 0 || stop_seen) $fatal(1, "stop or flush in a done job");
          end
          ResInvalid: begin
            if (!fail_seen || cmds_in_job != 0 || pass_idx != 0) $fatal(1, "invalid job ran");
          end
          default: begin
            // An abort that reaches the sequencer in its complete state or later
            // only sets the result, and the job has run as it would without it.
            if (!stop_seen) begin
              if (exp_result != ResAborted || abort_cyc + 2 < seq_cpl_cyc)
                $fatal(1, "failed job never stopped");
              if (flushes != 0) $fatal(1, "flush in a job that did not stop");
              if (desc_valid(
                      cur_desc
                  ) ? (pass_idx != exp_q.size() || pass_open) : (pass_idx != 0 || cmds_in_job != 0))
                $fatal(1, "late abort changed the run of the job");
            end else if (flushes != 1) begin
              $fatal(1, "failed job flushed %0d times", flushes);
            end
          end
        endcase
        cpl_log.push_back(record);
        cpl_cycle_log.push_back(cyc);
        cpl_cyc  = cyc;
        job_open = 0;
        jobs_done++;
      end

      if (!u_seq.busy && pass.cfg.kind != PassNone) $fatal(1, "cfg.kind set while not busy");
      prev_kind = pass.cfg.kind;
    end

    // The final pass of a job is held until the test releases it
    last_pass_ready = job_open && !failed && (pass_idx == exp_q.size()) && (pass_idx != 0)
        && (cmd_seen == exp_q[pass_idx-1].used);
    hold_done = hold_last_pass && job_open && (pass_idx == exp_q.size());
  end


  // ===========================================================================
  // APB master
  // ===========================================================================
  logic   [31:0] last_rdata;
  logic          last_err;
  longint        last_access;
  longint        last_sample;

  // One driver process performs every transfer, so that the many call sites
  // stay small after Verilator inlines the tasks.
  bit            apb_request;
  bit            request_write;
  logic   [11:0] request_addr;
  logic   [31:0] request_data;
  logic   [ 3:0] request_strb;
  longint        request_at;
  int            apb_count;

  initial begin
    apb_request = 0;
    apb_count   = 0;
  end

  // request_at is the cycle in which PREADY is high, or 0 for as soon as
  // possible. A write acts in that cycle, and a read returns the registers
  // of the cycle before it (last_sample).
  always begin : apb_driver
    wait (apb_request);
    if (request_at == 0) begin
      @(posedge clk);
      #1;
    end else begin
      if (cyc > request_at - 2) $fatal(1, "access at cycle %0d requested in cycle %0d", request_at, cyc);
      while (cyc < request_at - 2) begin
        @(posedge clk);
        #1;
      end
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = request_write;
    paddr   = request_addr;
    pwdata  = request_data;
    pstrb   = request_write ? request_strb : 4'b0000;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    if (pready) $fatal(1, "PREADY high in the first access cycle");
    last_sample = cyc;
    @(posedge clk);
    #1;
    @(negedge clk);
    if (!pready) $fatal(1, "PREADY low in the second access cycle");
    last_rdata  = prdata;
    last_err    = pslverr;
    last_access = cyc;
    @(posedge clk);
    #1;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    apb_request = 0;
    apb_count++;
  end

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input longint at);
    int ticket;
    request_write = write;
    request_addr  = addr;
    request_data  = data;
    request_strb  = strb;
    request_at    = at;
    ticket        = apb_count;
    apb_request   = 1;
    wait (apb_count != ticket);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                    input bit expect_err = 0);
    apb_xfer(1, addr, data, strb, 0);
    if (last_err != expect_err) $fatal(1, "write %h: PSLVERR %0d", addr, last_err);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    apb_xfer(0, addr, '0, '0, 0);
    if (last_err != expect_err) $fatal(1, "read %h: PSLVERR %0d", addr, last_err);
    data = last_rdata;
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] want, input bit expect_err = 0);
    logic [31:0] got;
    rd(addr, got, expect_err);
    if (got != want) $fatal(1, "read %h: got %h want %h", addr, got, want);
  endtask

  // ===========================================================================
  // Descriptors
  // ===========================================================================
  logic [15:0] next_tag;

  function automatic desc_t base_desc(int w, int h, int n);
    /* verilator no_inline_task */
    desc_t d;
    d               = '0;
    d.width         = 16'(w);
    d.height        = 16'(h);
    d.prev_base     = 32'h1000_0000;
    d.prev_stride   = 32'(r16(w) + 32);
    d.new_base      = 32'h2000_0000;
    d.new_stride    = 32'(r16(w) + 16);
    d.prev_pyr_base = 32'h3000_0000;
    d.new_pyr_base  = 32'h3800_0000;
    d.flow_base     = 32'h4000_0000;
    d.flow_stride   = 32'(r16(4 * w) + 64);
    d.work_base     = 32'h5000_0000;
    d.alpha2        = 24'd25600;
    for (int l = 0; l < 4; l++) d.iters[l] = IterW'(n);
    return d;
  endfunction

  function automatic desc_t small_desc(int n = 4);
    /* verilator no_inline_task */
    return base_desc(16 * (1 << (L - 1)) + 5, 16 * (1 << (L - 1)) + 3, n);
  endfunction

  task automatic write_staging(input desc_t d);
    logic [31:0] words[13];
    words[0]  = d.prev_base;
    words[1]  = d.prev_stride;
    words[2]  = d.new_base;
    words[3]  = d.new_stride;
    words[4]  = d.prev_pyr_base;
    words[5]  = d.new_pyr_base;
    words[6]  = d.flow_base;
    words[7]  = d.flow_stride;
    words[8]  = d.work_base;
    words[9]  = {d.height, d.width};
    words[10] = 32'(d.alpha2);
    words[11] = {1'b0, d.iters[3], 1'b0, d.iters[2], 1'b0, d.iters[1], 1'b0, d.iters[0]};
    words[12] = {15'd0, d.pyr_only, d.tag};
    for (int i = 0; i < 13; i++) wr(12'(12'h040 + 4 * i), words[i]);
  endtask

  function automatic desc_t pushed(desc_t d);
    /* verilator no_inline_task */
    desc_t p = d;
    if (p.alpha2 == 0) p.alpha2 = 24'd1;
    return p;
  endfunction

  // Push with the CTRL access at cycle at (0: next). Returns PSLVERR.
  task automatic push_at(input desc_t d, input longint at, input logic [2:0] extra, output bit err);
    apb_xfer(1, 12'h008, {29'd0, extra} | 32'd1, 4'hF, at);
    err = last_err;
    if (!err) tb_queue.push_back(pushed(d));
  endtask

  task automatic push(input desc_t d, input bit expect_err = 0);
    bit err;
    d.tag = next_tag;
    next_tag++;
    write_staging(d);
    push_at(d, 0, 3'b000, err);
    if (err != expect_err) $fatal(1, "push PSLVERR %0d, expected %0d", err, expect_err);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_quiet();
    while (job_open || tb_queue.size() != 0 || engine_busy) begin
      @(posedge clk);
    end
    #1;
  endtask

  // Read and pop every completion record, checking it against the log
  task automatic drain_records();
    logic [31:0] info;
    logic [31:0] value;
    cpl_t        want;
    forever begin
      rd(12'h020, info);
      if (!info[31]) break;
      if (cpl_log.size() == 0) $fatal(1, "completion FIFO holds an unlogged record");
      want = cpl_log.pop_front();
      if (info[15:0] != want.tag || info[18:16] != want.result || info[30:19] != 0) begin
        $fatal(1, "CPL_INFO %h, expected tag %h result %0d", info, want.tag, want.result);
      end
      rd_check(12'h024, want.fail_addr);
      rd_check(12'h028, want.cycles);
      wr(12'h02C, 32'h0);
    end
    if (info != 0) $fatal(1, "CPL_INFO %h with the FIFO empty", info);
    rd_check(12'h024, 32'h0);
    rd_check(12'h028, 32'h0);
    if (cpl_log.size() != 0) $fatal(1, "%0d logged records never reached CPL_INFO", cpl_log.size());
  endtask

  task automatic clear_hold();
    wr(12'h008, 32'h4);
  endtask

  // Run a job until its final pass has all commands, with the dones held
  task automatic run_to_last_pass(input desc_t d);
    hold_last_pass = 1;
    push(d);
    while (!last_pass_ready) @(posedge clk);
    wait_cycles(done_delay_max + 4);
  endtask

  // Release the held dones; they pulse in the returned cycle
  task automatic release_dones(output longint done_at);
    hold_last_pass = 0;
    done_at = cyc + 1;
  endtask

  task automatic status_check(input logic [31:0] want);
    rd_check(12'h00C, want);
  endtask

  function automatic logic [31:0] status_word(bit busy, bit hold, int queued, int records);
    /* verilator no_inline_task */
    return {24'd0, 3'(records), 3'(queued), hold, busy};
  endfunction

  task automatic inject_error(input dma_err_e kind, input logic [31:0] addr);
    err_kind   = kind;
    err_addr   = addr;
    err_inject = 1'b1;
    @(posedge clk);
    #1;
    err_inject = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------
  task automatic pop_record();
    logic [31:0] info;
    cpl_t        want;
    rd(12'h020, info);
    if (!info[31]) return;
    if (cpl_log.size() == 0) $fatal(1, "completion FIFO holds an unlogged record");
    want = cpl_log.pop_front();
    if (info[15:0] != want.tag || info[18:16] != want.result || info[30:19] != 0) begin
      $fatal(1, "CPL_INFO %h, expected tag %h result %0d", info, want.tag, want.result);
    end
    rd_check(12'h024, want.fail_addr);
    rd_check(12'h028, want.cycles);
    wr(12'h02C, 32'h0);
  endtask

  // Let every queued job finish, popping records so none waits for room
  task automatic finish_jobs();
    hold_last_pass = 0;
    while (job_open || tb_queue.size() != 0 || engine_busy) begin
      pop_record();
    end
    drain_records();
  endtask

  // Wait until the pushed jobs have ended (a job waiting for room counts too)
  task automatic wait_job_end();
    while (job_open || tb_queue.size() != 0) @(posedge clk);
    #1;
  endtask

  task automatic wait_pass(input int index);
    while (!(job_open && pass_idx >= index)) @(posedge clk);
    #1;
  endtask

  function automatic cpl_t last_record();
    if (cpl_log.size() == 0) $fatal(1, "no completion record logged");
    return cpl_log[cpl_log.size()-1];
  endfunction

  task automatic expect_last_result(input result_e want);
    if (last_record().result != want) begin
      $fatal(1, "record result %0d, expected %0d", last_record().result, want);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register reset values, access types, strobes and errors
  // ---------------------------------------------------------------------------
  task automatic t_regs_access();
    logic [31:0] value;
    logic [11:0] unmapped[$] = '{
        12'h01C,
        12'h030,
        12'h034,
        12'h038,
        12'h03C,
        12'h074,
        12'h078,
        12'h0FC,
        12'h100,
        12'h440,
        12'h808,
        12'hFFC
    };
    logic [11:0] staging[$] = '{
        12'h040,
        12'h044,
        12'h048,
        12'h04C,
        12'h050,
        12'h054,
        12'h058,
        12'h05C,
        12'h060,
        12'h064
    };
    desc_t d;

    // Access whose setup phase is the first cycle after reset
    apb_xfer(0, 12'h000, '0, '0, cyc + 2);
    if (last_err || last_rdata != IdValue) $fatal(1, "first read after reset: %h", last_rdata);

    // Reset values
    rd_check(12'h004, {5'd0, 11'(MAX_WIDTH), 8'd0, 4'(L), 4'(Ns)});
    foreach (staging[i]) rd_check(staging[i], '0);
    for (int a = 12'h008; a <= 12'h02C; a += 4) begin
      if (a == 12'h01C) continue;
      rd_check(12'(a), '0);
    end
    rd_check(12'h068, '0);
    rd_check(12'h06C, '0);
    rd_check(12'h070, '0);

    // Implemented bits
    foreach (staging[i]) begin
      wr(staging[i], 32'hFFFF_FFFF);
      rd_check(staging[i], 32'hFFFF_FFFF);
      wr(staging[i], 32'h0);
      rd_check(staging[i], 32'h0);
    end
    wr(12'h068, 32'hFFFF_FFFF);
    rd_check(12'h068, 32'h00FF_FFFF);
    wr(12'h06C, 32'hFFFF_FFFF);
    rd_check(12'h06C, 32'h7F7F_7F7F);
    wr(12'h070, 32'hFFFF_FFFF);
    rd_check(12'h070, 32'h0001_FFFF);

    // Byte strobes
    for (int strb = 0; strb < 16; strb++) begin
      logic [31:0] want;
      wr(12'h058, 32'hAABB_CCDD);
      wr(12'h058, 32'h1122_3344, 4'(strb));
      for (int b = 0; b < 4; b++)
      want[8*b+:8] = strb[b] ? 8'(32'h1122_3344 >> (8 * b)) : 8'(32'hAABB_CCDD >> (8 * b));
      rd_check(12'h058, want);
    end
    wr(12'h068, 32'h0012_3456);
    wr(12'h068, 32'hFFFF_FFFF, 4'b1000);
    rd_check(12'h068, 32'h0012_3456);
    wr(12'h068, 32'hFFAB_FFFF, 4'b0100);
    rd_check(12'h068, 32'h00AB_3456);

    // Read-only and write-only registers
    foreach (staging[i]) wr(staging[i], 32'h0);
    wr(12'h000, 32'hFFFF_FFFF);
    wr(12'h004, 32'hFFFF_FFFF);
    wr(12'h00C, 32'hFFFF_FFFF);
    wr(12'h020, 32'hFFFF_FFFF);
    wr(12'h024, 32'hFFFF_FFFF);
    wr(12'h028, 32'hFFFF_FFFF);
    rd_check(12'h000, IdValue);
    rd_check(12'h004, {5'd0, 11'(MAX_WIDTH), 8'd0, 4'(L), 4'(Ns)});
    rd_check(12'h00C, '0);
    rd_check(12'h020, '0);
    rd_check(12'h024, '0);
    rd_check(12'h028, '0);
    rd_check(12'h008, '0);
    rd_check(12'h02C, '0);

    // IRQ_ENABLE and the write-one-to-clear registers
    wr(12'h018, 32'hFFFF_FFFF);
    rd_check(12'h018, 32'h7);
    wr(12'h018, 32'h0, 4'b1110);
    rd_check(12'h018, 32'h7);
    wr(12'h018, 32'h0);
    rd_check(12'h018, 32'h0);
    wr(12'h010, 32'hFFFF_FFFF);
    rd_check(12'h010, '0);
    wr(12'h014, 32'hFFFF_FFFF);
    rd_check(12'h014, '0);

    // Offsets outside the map
    foreach (unmapped[i]) begin
      wr(unmapped[i], 32'h1234_5670, 4'hF, 1);
      rd_check(unmapped[i], '0, 1);
    end
    rd_check(12'h040, '0);
    rd_check(12'h048, '0);

    // Address bits 1:0 are ignored
    rd_check(12'h003, IdValue);
    wr(12'h05E, 32'h0000_0100);
    rd_check(12'h05C, 32'h0000_0100);
    wr(12'h05C, 32'h0);

    // CTRL needs byte 0, CPL_POP and CLEAR on an idle engine do nothing
    d = small_desc(3);
    d.tag = 16'hBEEF;
    write_staging(d);
    wr(12'h008, 32'h0000_0007, 4'b1110);
    wr(12'h02C, 32'h0);
    wr(12'h008, 32'h4);
    wait_cycles(10);
    status_check(status_word(0, 0, 0, 0));
    if (take_log.size() != 0) $fatal(1, "a job started without a push");

    // A zero ALPHA2 reads back as written and is pushed as one
    d.alpha2 = 0;
    push(d);
    rd_check(12'h068, 32'h0);
    finish_jobs();
  endtask

  // ---------------------------------------------------------------------------
  // Queue full and the push in a start cycle
  // ---------------------------------------------------------------------------
  task automatic t_queue_full();
    desc_t d = small_desc(3);
    run_to_last_pass(d);
    for (int i = 0; i < 4; i++) push(d);
    status_check(status_word(1, 0, 4, 0));
    push(d, 1);
    rd_check(12'h010, 32'h1);
    wr(12'h010, 32'h2);
    rd_check(12'h010, 32'h1);
    wr(12'h010, 32'h1, 4'b1110);
    rd_check(12'h010, 32'h1);
    wr(12'h010, 32'h1);
    rd_check(12'h010, 32'h0);
    status_check(status_word(1, 0, 4, 0));
    hold_last_pass = 0;
    wait_quiet();
    status_check(status_word(0, 0, 0, 5));
    drain_records();
  endtask

  task automatic t_push_take_sweep();
    desc_t  d = small_desc(2);
    desc_t  extra;
    longint done_at;
    longint take_at;
    int     first_take;
    bit     err;
    int     hits = 0;
    for (int k = 1; k <= 7; k++) begin
      run_to_last_pass(d);
      for (int i = 0; i < 4; i++) push(d);
      extra     = d;
      extra.tag = next_tag;
      next_tag++;
      write_staging(extra);
      first_take = take_log.size();
      release_dones(done_at);
      push_at(extra, done_at + k, 3'b000, err);
      while (take_log.size() <= first_take) @(posedge clk);
      take_at = take_log[first_take];
      if (last_access == take_at) hits++;
      if (err != (last_access < take_at)) begin
        $fatal(1, "push at %0d, take at %0d: PSLVERR %0d", last_access, take_at, err);
      end
      rd_check(12'h010, {31'd0, err});
      wr(12'h010, 32'h1);
      finish_jobs();
    end
    if (hits == 0) $fatal(1, "no push met the start cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Failure hold and clear
  // ---------------------------------------------------------------------------
  task automatic t_hold_clear();
    desc_t d = small_desc(2 * Ns + 1);
    desc_t bad = d;
    bit    err;
    bad.width = 16'(MAX_WIDTH + 1);
    drain_cycles = 200;

    // Error, refused push, clear parked during the drain
    push(d);
    push(d);
    wait_pass(2);
    inject_error(DmaErrBus, 32'h1234_5670);
    status_check(status_word(1, 1, 0, 0));
    push(d, 1);
    rd_check(12'h010, 32'h2);
    clear_hold();
    status_check(status_word(1, 1, 0, 0));
    wait_job_end();
    expect_last_result(ResBusErr);
    status_check(status_word(0, 0, 0, 1));
    rd_check(12'h014, 32'h2);
    push(d);
    wait_job_end();
    expect_last_result(ResDone);

    // Clear with the engine idle, and CLEAR with PUSH in one write
    push(bad);
    wait_job_end();
    expect_last_result(ResInvalid);
    status_check(status_word(0, 1, 0, 3));
    push(d, 1);
    d.tag = next_tag;
    next_tag++;
    write_staging(d);
    push_at(d, 0, 3'b100, err);
    if (err) $fatal(1, "CLEAR with PUSH refused");
    wait_job_end();
    expect_last_result(ResDone);

    // ABORT with PUSH while busy: the push meets the latch
    push(d);
    wait_pass(1);
    d.tag = next_tag;
    next_tag++;
    write_staging(d);
    push_at(d, 0, 3'b010, err);
    if (!err) $fatal(1, "push in the abort cycle accepted");
    wait_job_end();
    expect_last_result(ResAborted);
    status_check(status_word(0, 1, 0, 5));
    clear_hold();
    status_check(status_word(0, 0, 0, 5));
    clear_hold();
    status_check(status_word(0, 0, 0, 5));
    wr(12'h010, 32'h3);
    drain_records();
  endtask

  // The parked clear ends the hold in the cycle after the record
  task automatic t_clear_drain_sweep();
    desc_t         d = small_desc(2 * Ns + 1);
    longint        err_at;
    longint        offset = 0;
    int            hit_cpl = 0;
    int            hit_after = 0;
    logic   [31:0] status;
    drain_cycles = 12;
    for (int k = -2; k <= 3; k++) begin
      push(d);
      wait_pass(2);
      err_at = cyc;
      inject_error(DmaErrBus, 32'h0000_0040);
      apb_xfer(1, 12'h008, 32'h4, 4'hF, err_at + 3);
      if (k == -2) begin
        // Probe run: learn where the record lands
        wait_job_end();
        offset = cpl_cyc - err_at;
      end else begin
        apb_xfer(0, 12'h00C, '0, '0, err_at + offset + k + 1);
        status = last_rdata;
        wait_job_end();
        if (err_at + offset != cpl_cyc) $fatal(1, "drain length changed between runs");
        if (last_sample == cpl_cyc) hit_cpl++;
        if (last_sample == cpl_cyc + 1) hit_after++;
        if (status[1] != (last_sample <= cpl_cyc)) begin
          $fatal(1, "HOLD %0d read at %0d, record at %0d", status[1], last_sample, cpl_cyc);
        end
      end
      status_check(status_word(0, 0, 0, 1));
      drain_records();
    end
    if (hit_cpl == 0 || hit_after == 0) $fatal(1, "sweep missed the completion cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Aborts
  // ---------------------------------------------------------------------------
  task automatic t_abort_idle();
    desc_t d = small_desc(3);
    wr(12'h008, 32'h2);
    wait_cycles(4);
    status_check(status_word(0, 0, 0, 0));
    rd_check(12'h014, '0);
    if (abort_cyc != -1) $fatal(1, "abort pulse with no job");
    push(d);
    wait_job_end();
    expect_last_result(ResDone);
    wr(12'h008, 32'h2);
    status_check(status_word(0, 0, 0, 1));
    drain_records();
  endtask

  task automatic t_abort_sweep();
    desc_t  d = small_desc(2);
    longint done_at;
    longint access;
    int     hit_busy = 0;
    int     hit_cpl = 0;
    int     hit_after = 0;
    for (int k = 1; k <= 7; k++) begin
      run_to_last_pass(d);
      release_dones(done_at);
      apb_xfer(1, 12'h008, 32'h2, 4'hF, done_at + k);
      access = last_access;
      wait_job_end();
      wait_cycles(2);
      if (access < cpl_cyc) begin
        hit_busy++;
        expect_last_result(ResAborted);
        status_check(status_word(0, 1, 0, 1));
        clear_hold();
      end else begin
        if (access == cpl_cyc) hit_cpl++;
        else hit_after++;
        if (abort_cyc == access) $fatal(1, "abort accepted at %0d, record at %0d", access, cpl_cyc);
        expect_last_result(ResDone);
      end
      status_check(status_word(0, 0, 0, 1));
      drain_records();
    end
    if (hit_busy == 0 || hit_cpl == 0 || hit_after == 0) $fatal(1, "abort sweep incomplete");
  endtask

  // ---------------------------------------------------------------------------
  // Bus and window errors
  // ---------------------------------------------------------------------------
  task automatic t_errors();
    desc_t  d = small_desc(2 * Ns + 1);
    longint at;
    drain_cycles = 8;

    // Bus error in the first pass
    push(d);
    wait_pass(1);
    wait_cycles(2);
    inject_error(DmaErrBus, 32'h2000_0100);
    wait_job_end();
    expect_last_result(ResBusErr);
    rd_check(12'h014, 32'h2);
    wr(12'h014, 32'h2);
    clear_hold();

    // Window error in a later pass
    push(d);
    wait_pass(3);
    inject_error(DmaErrWindow, 32'h5000_0000);
    wait_job_end();
    expect_last_result(ResWinErr);
    clear_hold();

    // Abort and error latched in the same cycle, and one cycle either side.
    // The error latches two cycles after the DMA reports it.
    for (int offset = -1; offset <= 1; offset++) begin
      push(d);
      wait_pass(2);
      at = cyc + 4;
      fork
        apb_xfer(1, 12'h008, 32'h2, 4'hF, at);
        begin
          while (cyc < at - 2 + offset) begin
            @(posedge clk);
            #1;
          end
          inject_error(DmaErrBus, 32'h3000_0000);
        end
      join
      wait_job_end();
      if (fail_cyc != at + offset || abort_cyc != at) begin
        $fatal(1, "abort latched at %0d, error at %0d, expected %0d and %0d", abort_cyc, fail_cyc, at,
               at + offset);
      end
      expect_last_result(offset >= 0 ? ResAborted : ResBusErr);
      rd_check(12'h014, offset >= 0 ? 32'h4 : 32'h2);
      wr(12'h014, 32'h7);
      clear_hold();
    end
    drain_records();

    // Only the first error counts
    push(d);
    wait_pass(2);
    inject_error(DmaErrBus, 32'h1000_0010);
    wait_cycles(1);
    inject_error(DmaErrWindow, 32'h1000_0020);
    wr(12'h008, 32'h2);
    wait_job_end();
    expect_last_result(ResBusErr);
    clear_hold();

    // Abort first, error later
    push(d);
    wait_pass(2);
    wr(12'h008, 32'h2);
    inject_error(DmaErrBus, 32'h1000_0030);
    wait_job_end();
    expect_last_result(ResAborted);
    clear_hold();

    // A clean job after the failures, once the records are read
    drain_records();
    push(d);
    wait_job_end();
    expect_last_result(ResDone);
    finish_jobs();
  endtask

  // A push in the cycle the error is latched is refused like one in the hold
  task automatic t_push_latch_sweep();
    desc_t  d = small_desc(2 * Ns + 1);
    desc_t  extra;
    longint at;
    bit     err;
    int     hits = 0;
    drain_cycles = 6;
    for (int k = -2; k <= 2; k++) begin
      push(d);
      extra     = d;
      extra.tag = next_tag;
      next_tag++;
      write_staging(extra);
      wait_pass(2);
      at = cyc + 4;
      fork
        push_at(extra, at + k, 3'b000, err);
        begin
          while (cyc < at - 2) begin
            @(posedge clk);
            #1;
          end
          inject_error(DmaErrBus, 32'h0000_0100);
        end
      join
      wait_job_end();
      if (last_access == fail_cyc) hits++;
      if (err != (last_access >= fail_cyc)) begin
        $fatal(1, "push at %0d, failure at %0d: PSLVERR %0d", last_access, fail_cyc, err);
      end
      expect_last_result(ResBusErr);
      status_check(status_word(0, 1, 0, 1));
      rd_check(12'h010, {30'd0, err, 1'b0});
      wr(12'h010, 32'h3);
      clear_hold();
      drain_records();
    end
    if (hits == 0) $fatal(1, "no push met the failure cycle");
  endtask

  // A failure while commands wait for the DMA withdraws them
  task automatic t_fail_pending_command();
    desc_t d = small_desc(2 * Ns + 1);
    block_ready = 1;
    push(d);
    wait_pass(1);
    wait_cycles(5);
    if (cmd_valid == '0) $fatal(1, "no command waiting");
    wr(12'h008, 32'h2);
    wait_job_end();
    expect_last_result(ResAborted);
    if (cmd_valid != '0) $fatal(1, "command still offered after the job ended");
    block_ready = 0;
    clear_hold();

    // Error with one channel taken and the others waiting
    push(d);
    wait_pass(2);
    block_ready = 1;
    wait_pass(3);
    inject_error(DmaErrBus, 32'h0000_0200);
    wait_job_end();
    expect_last_result(ResBusErr);
    block_ready = 0;
    clear_hold();

    push(d);
    wait_job_end();
    expect_last_result(ResDone);
    drain_records();
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back jobs
  // ---------------------------------------------------------------------------
  task automatic t_back_to_back();
    desc_t  good = small_desc(Ns + 1);
    desc_t  wide = good;
    desc_t  odd = good;
    desc_t  late = good;
    longint done_at;
    wide.width     = 16'(MAX_WIDTH + 1);
    odd.new_base   = good.new_base + 32'h8;
    late.work_base = 32'(Top - wflow_off(good, L) + 16);

    // Done then invalid
    push(good);
    push(wide);
    wait_job_end();
    if (take_log[1] != cpl_cycle_log[0] + 1)
      $fatal(1, "second job started %0d cycles late", take_log[1] - cpl_cycle_log[0] - 1);
    expect_last_result(ResInvalid);
    clear_hold();

    // An end check fails late, after the next push was queued. The job ahead
    // is held in its last pass so that both pushes land before the check.
    run_to_last_pass(good);
    push(late);
    push(good);
    release_dones(done_at);
    wait_job_end();
    expect_last_result(ResInvalid);
    wait_cycles(20);
    status_check(status_word(0, 1, 0, 4));
    if (take_log.size() != 4) $fatal(1, "a job ran after the failure");
    clear_hold();
    drain_records();

    // Done, done, invalid, back to back
    push(good);
    push(good);
    push(wide);
    wait_quiet();
    if (cpl_log.size() != 3) $fatal(1, "%0d records, expected 3", cpl_log.size());
    if (cpl_log[0].result != ResDone || cpl_log[1].result != ResDone || cpl_log[2].result != ResInvalid)
      $fatal(1, "wrong results in the run of three");
    for (int i = 0; i < 2; i++) begin
      if (take_log[5+i] != cpl_cycle_log[4+i] + 1) $fatal(1, "job %0d started late", 5 + i);
    end
    clear_hold();
    drain_records();

    // Invalid jobs in a row, each after a clear
    push(odd);
    wait_job_end();
    clear_hold();
    push(wide);
    wait_job_end();
    clear_hold();
    push(good);
    wait_job_end();
    expect_last_result(ResDone);
    drain_records();
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor validation
  // ---------------------------------------------------------------------------
  task automatic run_case(input string name, input desc_t d, input bit want_valid);
    if (desc_valid(d) != want_valid) $fatal(1, "case %s: testbench rule disagrees", name);
    push(d);
    wait_job_end();
    expect_last_result(want_valid ? ResDone : ResInvalid);
    if (!want_valid) clear_hold();
    if (cpl_log.size() >= 4) drain_records();
  endtask

  string case_names[$];
  desc_t case_descs[$];
  bit    case_valid[$];

  function automatic void add_case(input string name, input desc_t d, input bit want_valid);
    case_names.push_back(name);
    case_descs.push_back(d);
    case_valid.push_back(want_valid);
  endfunction

  task automatic t_invalid_cases();
    int    w = 16 * (1 << (L - 1)) * 2 + 1;
    int    h = 16 * (1 << (L - 1)) + 7;
    desc_t ok = base_desc(w, h, 5);
    desc_t d;
    longint size;

    add_case("reference", ok, 1);

    // Iteration counts
    d = ok;
    d.iters[0] = 0;
    add_case("iters_zero_level0", d, 0);
    d = ok;
    d.iters[L-1] = 65;
    add_case("iters_65_top", d, 0);
    d = ok;
    d.iters[L-1] = 127;
    add_case("iters_127_top", d, 0);
    d = ok;
    d.iters[L-1] = 64;
    d.iters[0] = 1;
    add_case("iters_64_and_1", d, 1);
    if (L < 4) begin
      d = ok;
      d.iters[3] = 0;
      add_case("unused_level_zero", d, 1);
      d = ok;
      d.iters[L] = 127;
      add_case("unused_level_127", d, 1);
    end

    // Size limits
    d = base_desc(MAX_WIDTH + 1, h, 5);
    add_case("width_over_max", d, 0);
    d = base_desc(MAX_WIDTH, h, 5);
    add_case("width_max", d, 1);
    d = base_desc(w, 4096, 5);
    add_case("height_4096", d, 0);
    d = base_desc(w, 4095, 5);
    add_case("height_4095", d, 1);
    d = base_desc(15 << (L - 1), h, 5);
    add_case("coarse_width_15", d, 0);
    d = base_desc((15 << (L - 1)) + 1, h, 5);
    add_case("coarse_width_16", d, 1);
    d = base_desc(w, 15 << (L - 1), 5);
    add_case("coarse_height_15", d, 0);
    d = base_desc(w, (15 << (L - 1)) + 1, 5);
    add_case("coarse_height_16", d, 1);
    d = ok;
    d.width = 0;
    add_case("width_zero", d, 0);
    d = ok;
    d.height = 0;
    add_case("height_zero", d, 0);

    // Alignment
    d = ok;
    d.prev_base += 8;
    add_case("prev_base_align", d, 0);
    d = ok;
    d.prev_stride += 8;
    add_case("prev_stride_align", d, 0);
    d = ok;
    d.new_base += 4;
    add_case("new_base_align", d, 0);
    d = ok;
    d.new_stride += 2;
    add_case("new_stride_align", d, 0);
    d = ok;
    d.prev_pyr_base += 1;
    add_case("prev_pyr_base_align", d, 0);
    d = ok;
    d.new_pyr_base += 8;
    add_case("new_pyr_base_align", d, 0);
    d = ok;
    d.flow_base += 8;
    add_case("flow_base_align", d, 0);
    d = ok;
    d.flow_stride += 8;
    add_case("flow_stride_align", d, 0);
    d = ok;
    d.work_base += 8;
    add_case("work_base_align", d, 0);

    // Strides
    d = ok;
    d.prev_stride = 32'(r16(w) - 16);
    add_case("prev_stride_short", d, 0);
    d = ok;
    d.new_stride = 32'(r16(w) - 16);
    add_case("new_stride_short", d, 0);
    d = ok;
    d.flow_stride = 32'(r16(4 * w) - 16);
    add_case("flow_stride_short", d, 0);
    d = base_desc(w - 1, h, 5);
    d.prev_stride = 32'(w - 1);
    d.new_stride = 32'(w - 1);
    d.flow_stride = 32'(4 * (w - 1));
    add_case("strides_exact", d, 1);

    // Buffer ends
    size = longint'(ok.prev_stride) * h;
    d = ok;
    d.prev_base = 32'(Top - size);
    add_case("prev_end_top", d, 1);
    d = ok;
    d.prev_base = 32'(Top - size + 16);
    add_case("prev_end_past", d, 0);
    size = longint'(ok.new_stride) * h;
    d = ok;
    d.new_base = 32'(Top - size);
    add_case("new_end_top", d, 1);
    d = ok;
    d.new_base = 32'(Top - size + 16);
    add_case("new_end_past", d, 0);
    size = longint'(ok.flow_stride) * h;
    d = ok;
    d.flow_base = 32'(Top - size);
    add_case("flow_end_top", d, 1);
    d = ok;
    d.flow_base = 32'(Top - size + 16);
    add_case("flow_end_past", d, 0);
    size = wflow_off(ok, L);
    d = ok;
    d.work_base = 32'(Top - size);
    add_case("work_end_top", d, 1);
    d = ok;
    d.work_base = 32'(Top - size + 16);
    add_case("work_end_past", d, 0);
    if (L > 1) begin
      size = pyr_off(ok, L);
      d = ok;
      d.prev_pyr_base = 32'(Top - size);
      add_case("prev_pyr_end_top", d, 1);
      d = ok;
      d.prev_pyr_base = 32'(Top - size + 16);
      add_case("prev_pyr_end_past", d, 0);
      d = ok;
      d.new_pyr_base = 32'(Top - size);
      add_case("new_pyr_end_top", d, 1);
      d = ok;
      d.new_pyr_base = 32'(Top - size + 16);
      add_case("new_pyr_end_past", d, 0);
    end
    d = ok;
    d.prev_stride = 32'hFFFF_FFF0;
    add_case("prev_size_over_33_bits", d, 0);
    d = ok;
    d.flow_stride = 32'h8000_0000;
    d.height = 2;
    d.width = 16;
    if (L == 1) add_case("flow_size_2_pow_32", d, 0);

    // Pyramid-only descriptors check only their own fields
    d             = ok;
    d.pyr_only    = 1;
    d.prev_base   = 32'h0000_0003;
    d.prev_stride = 32'h0;
    d.flow_stride = 32'h0;
    d.work_base   = 32'hFFFF_FFF1;
    d.iters       = '0;
    add_case("pyr_only_loose", d, 1);
    d.new_pyr_base += 8;
    add_case("pyr_only_new_pyr_align", d, 0);
    d = ok;
    d.pyr_only = 1;
    d.new_stride = 32'(r16(w) - 16);
    add_case("pyr_only_new_stride", d, 0);
    d = ok;
    d.pyr_only = 1;
    d.width = 16'(MAX_WIDTH + 1);
    add_case("pyr_only_width", d, 0);

    // ALPHA2 of zero runs with one
    d = ok;
    d.alpha2 = 0;
    add_case("alpha2_zero", d, 1);

    foreach (case_names[i]) run_case(case_names[i], case_descs[i], case_valid[i]);
    drain_records();
  endtask

  // ---------------------------------------------------------------------------
  // Pass schedule and windows
  // ---------------------------------------------------------------------------
  task automatic t_schedule();
    int        counts                      [$] = '{1, 8, 9, 16, 64};
    int        expected = 0;
    int        w = 16 * (1 << (L - 1)) + 5;
    int        h = 16 * (1 << (L - 1)) + 3;
    desc_t     jobs                        [$];
    desc_t     d;
    exp_pass_t passes                      [$];

    foreach (counts[i]) jobs.push_back(base_desc(w, h, counts[i]));
    d = base_desc(w, h, 1);
    d.iters[0] = 9;
    d.iters[1] = 16;
    d.iters[2] = 1;
    d.iters[3] = 64;
    jobs.push_back(d);
    d.iters[0] = 64;
    d.iters[1] = 1;
    d.iters[2] = 9;
    d.iters[3] = 8;
    jobs.push_back(d);
    jobs.push_back(base_desc(MAX_WIDTH, 4095, 9));
    jobs.push_back(base_desc(w + 1, h + 2, 17));
    jobs.push_back(base_desc(16 << (L - 1), 16 << (L - 1), 2 * Ns));
    d = base_desc(w, h, 64);
    d.pyr_only = 1;
    jobs.push_back(d);

    foreach (jobs[i]) begin
      expect_passes(jobs[i], passes);
      expected += passes.size();
      push(jobs[i]);
      if (i % 4 == 3) finish_jobs();
    end
    finish_jobs();
    if (total_passes != expected) $fatal(1, "%0d passes, expected %0d", total_passes, expected);
    if (jobs_done != jobs.size()) $fatal(1, "%0d jobs done of %0d", jobs_done, jobs.size());
  endtask

  task automatic t_windows();
    int    w = 16 * (1 << (L - 1)) + 9;
    int    h = 16 * (1 << (L - 1)) + 1;
    desc_t ok = base_desc(w, h, 2 * Ns + 1);
    desc_t cases                            [$];
    desc_t d;
    int    windows_before;

    d = ok;
    d.prev_base = 32'(Top - longint'(ok.prev_stride) * h);
    cases.push_back(d);
    d = ok;
    d.new_base = 32'(Top - longint'(ok.new_stride) * h);
    cases.push_back(d);
    d = ok;
    d.flow_base = 32'(Top - longint'(ok.flow_stride) * h);
    cases.push_back(d);
    d = ok;
    d.work_base = 32'(Top - wflow_off(ok, L));
    cases.push_back(d);
    if (L > 1) begin
      d = ok;
      d.prev_pyr_base = 32'(Top - pyr_off(ok, L));
      cases.push_back(d);
      d = ok;
      d.new_pyr_base = 32'(Top - pyr_off(ok, L));
      cases.push_back(d);
    end
    foreach (cases[i]) begin
      windows_before = top_windows;
      push(cases[i]);
      wait_job_end();
      expect_last_result(ResDone);
      if (top_windows == windows_before) $fatal(1, "case %0d: no window ended at 2^32", i);
      drain_records();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Completion FIFO
  // ---------------------------------------------------------------------------
  task automatic t_cpl_full();
    desc_t  d = small_desc(2);
    longint done_at;
    longint start;
    int     hits = 0;
    for (int i = 0; i < 5; i++) push(d);
    while (take_log.size() < 2) @(posedge clk);
    push(d);
    while (jobs_done < 5) @(posedge clk);
    wait_cycles(100);
    if (take_log.size() != 5 || job_open) $fatal(1, "a job started with the FIFO full");
    status_check(status_word(0, 0, 1, 5));
    start = take_log.size();
    pop_record();
    while (take_log.size() == start) @(posedge clk);
    wait_job_end();
    status_check(status_word(0, 0, 0, 5));
    drain_records();

    // Pop in the cycle a record is written
    for (int k = 1; k <= 5; k++) begin
      push(d);
      push(d);
      wait_quiet();
      run_to_last_pass(d);
      release_dones(done_at);
      apb_xfer(1, 12'h02C, '0, 4'hF, done_at + k);
      void'(cpl_log.pop_front());
      wait_job_end();
      if (last_access == cpl_cyc) hits++;
      status_check(status_word(0, 0, 0, 2));
      drain_records();
    end
    if (hits == 0) $fatal(1, "no pop met a completion");
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  // Called at the falling edge of the completion cycle
  task automatic expect_irq_after(input longint set_cycle);
    @(negedge clk);
    if (cyc != set_cycle + 1 || irq) $fatal(1, "irq early at %0d", cyc);
    @(negedge clk);
    if (!irq) $fatal(1, "irq missing at %0d", cyc);
  endtask

  task automatic t_irq();
    desc_t d = small_desc(2);
    desc_t bad = d;
    bad.width = 16'(MAX_WIDTH + 1);

    wr(12'h018, 32'h1);
    push(d);
    while (!record_valid) @(negedge clk);
    expect_irq_after(cyc);
    rd_check(12'h014, 32'h1);
    wr(12'h014, 32'h1, 4'b1110);
    wr(12'h014, 32'h6);
    rd_check(12'h014, 32'h1);
    if (!irq) $fatal(1, "irq dropped without a clear");
    wr(12'h014, 32'h1);
    if (!irq) $fatal(1, "irq dropped in the cycle after the clear");
    @(negedge clk);
    @(negedge clk);
    if (irq) $fatal(1, "irq still high after the clear");
    rd_check(12'h014, 32'h0);

    // Masked cause, then unmasked
    push(bad);
    wait_job_end();
    wait_cycles(4);
    rd_check(12'h014, 32'h2);
    if (irq) $fatal(1, "masked cause raised irq");
    wr(12'h018, 32'h3);
    if (irq) $fatal(1, "irq raised in the enable write");
    wait_cycles(1);
    if (!irq) $fatal(1, "irq missing after the enable");
    wr(12'h014, 32'h2);
    wait_cycles(1);
    if (irq) $fatal(1, "irq high after clearing ERROR");
    clear_hold();

    // Abort cause
    wr(12'h018, 32'h4);
    push(d);
    wait_pass(1);
    wr(12'h008, 32'h2);
    while (!record_valid) @(negedge clk);
    expect_irq_after(cyc);
    rd_check(12'h014, 32'h4);
    rd_check(12'h018, 32'h4);
    wr(12'h018, 32'h0);
    wait_cycles(1);
    if (irq) $fatal(1, "irq high with every cause masked");
    wr(12'h014, 32'h7);
    clear_hold();
    drain_records();
  endtask

  // A cause set and cleared in the same cycle stays set
  task automatic t_irq_w1c_sweep();
    desc_t         d = small_desc(2);
    longint        done_at;
    longint        access;
    logic   [31:0] value;
    int            hits = 0;
    for (int k = 1; k <= 6; k++) begin
      run_to_last_pass(d);
      release_dones(done_at);
      apb_xfer(1, 12'h014, 32'h1, 4'hF, done_at + k);
      access = last_access;
      wait_job_end();
      rd(12'h014, value);
      if (access == cpl_cyc) hits++;
      if (value[0] != (access <= cpl_cyc)) begin
        $fatal(1, "DONE bit %0d after a clear at %0d, record at %0d", value[0], access, cpl_cyc);
      end
      drain_records();
      wr(12'h014, 32'h7);
    end
    if (hits == 0) $fatal(1, "no clear met the completion");
  endtask

  // Each test runs in its own process, which keeps the generated code of
  // every process small enough to compile quickly.
  string test_names[$] = '{
      "regs_access",
      "queue_full",
      "push_take_sweep",
      "hold_clear",
      "clear_drain_sweep",
      "abort_idle",
      "abort_sweep",
      "errors",
      "push_latch_sweep",
      "back_to_back",
      "invalid_cases",
      "schedule",
      "windows",
      "cpl_full",
      "irq",
      "irq_w1c_sweep",
      "fail_pending_command"
  };
  bit tests_started;
  bit test_finished;

  initial begin
    wait (tests_started);
    if (test_name == "fail_pending_command") begin
      t_fail_pending_command();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "regs_access") begin
      t_regs_access();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "queue_full") begin
      t_queue_full();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "push_take_sweep") begin
      t_push_take_sweep();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "hold_clear") begin
      t_hold_clear();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "clear_drain_sweep") begin
      t_clear_drain_sweep();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "abort_idle") begin
      t_abort_idle();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "abort_sweep") begin
      t_abort_sweep();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "errors") begin
      t_errors();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "push_latch_sweep") begin
      t_push_latch_sweep();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "back_to_back") begin
      t_back_to_back();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "invalid_cases") begin
      t_invalid_cases();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "schedule") begin
      t_schedule();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "windows") begin
      t_windows();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "cpl_full") begin
      t_cpl_full();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "irq") begin
      t_irq();
      test_finished = 1;
    end
  end

  initial begin
    wait (tests_started);
    if (test_name == "irq_w1c_sweep") begin
      t_irq_w1c_sweep();
      test_finished = 1;
    end
  end

  string test_name;
  string seed_name;

  initial begin
    int unsigned seed;

    tests_started  = 0;
    test_finished  = 0;
    psel           = 0;
    penable        = 0;
    pwrite         = 0;
    paddr          = 0;
    pwdata         = 0;
    pstrb          = 0;
    random_ready   = 0;
    block_ready    = 0;
    done_delay_max = 6;
    hold_last_pass = 0;
    drain_cycles   = 5;
    err_inject     = 0;
    err_kind       = DmaErrNone;
    err_addr       = 0;
    next_tag       = 16'h0100;
    watchdog_limit = 50_000;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "plain";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    if ($test$plusargs("random_ready")) random_ready = 1;
    void'($value$plusargs("done_delay=%d", done_delay_max));

    seed = 32'd2166136261;
    for (int i = 0; i < seed_name.len(); i++) seed = (seed ^ 32'(seed_name[i])) * 32'd16777619;
    void'($urandom(seed));

    rst_n = 0;
    repeat (4) begin
      @(negedge clk);
      if (pready) $fatal(1, "PREADY high in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1;

    if (!(test_name inside {test_names})) $fatal(1, "unknown test %s", test_name);
    tests_started = 1;
    wait (test_finished);

    wait_quiet();
    $display("cycles: %0d of %0d", cyc, watchdog_limit);
    $display("TB PASS");
    $finish;
  end

endmodule
