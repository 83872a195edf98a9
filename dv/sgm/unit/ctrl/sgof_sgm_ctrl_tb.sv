// =============================================================================
// sgof_sgm_ctrl_tb.sv : stereo registers and sequencer testbench
// =============================================================================

module sgof_sgm_ctrl_tb
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = SgmDefaultMaxWidth,
    parameter int unsigned MAX_DISP  = SgmDefaultMaxDisp
);

  localparam int unsigned NumCh = 4;
  localparam longint Top = 64'h1_0000_0000;
  localparam int ExpectAny = 2;

  // The sequencer writes the record of an invalid job six cycles after its
  // start, so the count holds seven cycles.
  localparam longint InvalidCycles = 7;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cyc;
  longint watchdog_limit;

  initial begin
    clk = 1'b0;
    cyc = 0;
    watchdog_limit = 20000;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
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
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  sgof_sgm_job_if job ();
  sgof_sgm_ctl_if ctl ();
  sgof_dma_cmd_if left_cmd ();
  sgof_dma_cmd_if right_cmd ();
  sgof_dma_cmd_if even_cmd ();
  sgof_dma_cmd_if odd_cmd ();
  sgof_dma_ctl_if dma ();

  sgof_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  sgof_sgm_regs #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) u_regs (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .paddr_i  (paddr),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (pprot),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .irq_o    (irq),
      .job      (job)
  );

  sgof_sgm_seq #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) u_seq (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .job      (job),
      .ctl      (ctl),
      .left_cmd (left_cmd),
      .right_cmd(right_cmd),
      .even_cmd (even_cmd),
      .odd_cmd  (odd_cmd),
      .dma      (dma)
  );

  logic               random_ready;
  logic               block_ready;
  int unsigned        done_delay;
  int unsigned        done_jitter;
  logic               hold_done;
  int unsigned        drain_cycles;
  logic               err_inject;
  dma_err_e           err_kind;
  logic        [31:0] err_addr;
  int unsigned        late_error_lag;

  sgof_sgm_ctrl_dma_model u_dma (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctl             (dma),
      .left_cmd        (left_cmd),
      .right_cmd       (right_cmd),
      .even_cmd        (even_cmd),
      .odd_cmd         (odd_cmd),
      .random_ready_i  (random_ready),
      .block_ready_i   (block_ready),
      .done_delay_i    (done_delay),
      .done_jitter_i   (done_jitter),
      .hold_done_i     (hold_done),
      .drain_cycles_i  (drain_cycles),
      .err_inject_i    (err_inject),
      .err_kind_i      (err_kind),
      .err_addr_i      (err_addr),
      .late_error_lag_i(late_error_lag)
  );

  logic     [NumCh-1:0] cmd_valid;
  logic     [NumCh-1:0] cmd_ready;
  dma_cmd_t             cmd_word  [NumCh];

  assign cmd_valid   = {odd_cmd.valid, even_cmd.valid, right_cmd.valid, left_cmd.valid};
  assign cmd_ready   = {odd_cmd.ready, even_cmd.ready, right_cmd.ready, left_cmd.ready};
  assign cmd_word[0] = left_cmd.cmd;
  assign cmd_word[1] = right_cmd.cmd;
  assign cmd_word[2] = even_cmd.cmd;
  assign cmd_word[3] = odd_cmd.cmd;

  // ===========================================================================
  // Datasheet rules
  // ===========================================================================
  function automatic bit desc_valid(sgm_desc_t d);
    longint w = longint'(d.width);
    longint h = longint'(d.height);
    longint n = longint'(d.ndisp);
    if (n % 16 != 0 || n < 32 || n > MAX_DISP) return 0;
    if (w < n || w > MAX_WIDTH) return 0;
    if (h < 8 || h > 4095) return 0;
    if (d.p1 < 1 || d.p2 < d.p1) return 0;
    if ((d.left_base % 16) != 0 || (d.left_stride % 16) != 0) return 0;
    if ((d.right_base % 16) != 0 || (d.right_stride % 16) != 0) return 0;
    if ((d.out_base % 16) != 0 || (d.out_stride % 16) != 0) return 0;
    if (longint'(d.left_stride) < w || longint'(d.right_stride) < w) return 0;
    if (longint'(d.out_stride) < 2 * w) return 0;
    if (longint'(d.left_base) + longint'(d.left_stride) * h > Top) return 0;
    if (longint'(d.right_base) + longint'(d.right_stride) * h > Top) return 0;
    if (longint'(d.out_base) + longint'(d.out_stride) * h > Top) return 0;
    return 1;
  endfunction

  function automatic dma_cmd_t expected_cmd(sgm_desc_t d, int ch);
    dma_cmd_t c;
    longint   h = longint'(d.height);
    longint   base;
    longint   stride;
    longint   rows;
    longint   win_lo;
    longint   win_hi;
    case (ch)
      0: begin
        base   = d.left_base;
        stride = d.left_stride;
        rows   = h;
        win_lo = d.left_base;
        win_hi = longint'(d.left_base) + longint'(d.left_stride) * h;
      end
      1: begin
        base   = d.right_base;
        stride = d.right_stride;
        rows   = h;
        win_lo = d.right_base;
        win_hi = longint'(d.right_base) + longint'(d.right_stride) * h;
      end
      2: begin
        base   = d.out_base;
        stride = 2 * longint'(d.out_stride);
        rows   = (h + 1) / 2;
        win_lo = d.out_base;
        win_hi = longint'(d.out_base) + longint'(d.out_stride) * h;
      end
      default: begin
        base   = longint'(d.out_base) + longint'(d.out_stride);
        stride = 2 * longint'(d.out_stride);
        rows   = h / 2;
        win_lo = d.out_base;
        win_hi = longint'(d.out_base) + longint'(d.out_stride) * h;
      end
    endcase
    c.base    = base[31:0];
    c.stride  = stride[31:0];
    c.row_len = d.width[DimW-1:0];
    c.rows    = rows[DimW-1:0];
    c.esize   = (ch < 2) ? Elem1 : Elem2;
    c.win_lo  = win_lo[31:0];
    c.win_hi  = win_hi[32:0];
    return c;
  endfunction

  function automatic sgm_cfg_t expected_cfg(sgm_desc_t d);
    sgm_cfg_t c;
    c.width  = d.width[DimW-1:0];
    c.height = d.height[DimW-1:0];
    c.ndisp  = d.ndisp;
    c.groups = GroupsW'(d.ndisp / 16);
    c.p1     = d.p1;
    c.p2     = d.p2;
    c.lr_en  = d.lr_en;
    c.lr_max = d.lr_max;
    return c;
  endfunction

  // ===========================================================================
  // Reference model of the register unit, fed from the ports
  // ===========================================================================
  localparam int NumStaging = 9;

  logic      [     31:0] stage_m                [NumStaging];
  sgm_desc_t             queue_m                [         $];
  sgm_cpl_t              cplq_m                 [         $];
  bit                    busy_m;
  sgm_desc_t             job_desc_m;
  longint                job_start_m;
  bit                    job_aborted_m;
  bit                    job_err_m;
  longint                job_err_cyc_m;
  dma_err_e              job_err_kind_m;
  logic      [     31:0] job_err_addr_m;
  logic      [NumCh-1:0] job_taken_m;
  int                    job_dp_starts_m;
  int                    job_flushes_m;
  bit                    desc_check_m;
  bit                    sticky_m;
  logic      [      2:0] irq_status_m;
  logic      [      2:0] irq_enable_m;
  bit                    irq_pipe_m;
  logic      [     31:0] read_expect_m;
  bit                    stop_seen_m;

  // Results and counts seen, for the tests
  int                    records_m;
  int                    starts_m;
  int                    result_count_m         [         8];
  sgm_cpl_t              last_record_m;

  // Meetings the sweeps must hit
  int                    cov_full_push_at_start;
  int                    cov_refused_push;
  int                    cov_abort_start_cycle;
  int                    cov_abort_record_cycle;
  int                    cov_abort_idle_queue;
  int                    cov_abort_with_push;
  int                    cov_abort_in_drain;
  int                    cov_abort_with_error;
  int                    cov_pop_with_record;
  int                    cov_irq_set_and_clear;
  int                    cov_late_error;

  function automatic int staging_index(logic [11:0] addr);
    if (addr[11:8] != 0 || addr[1:0] != 0) return -1;
    case (addr[7:0])
      SgmRegLeftBase:    return 0;
      SgmRegLeftStride:  return 1;
      SgmRegRightBase:   return 2;
      SgmRegRightStride: return 3;
      SgmRegOutBase:     return 4;
      SgmRegOutStride:   return 5;
      SgmRegSize:        return 6;
      SgmRegMatch:       return 7;
      SgmRegTag:         return 8;
      default:           return -1;
    endcase
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    if (addr[11:8] != 0) return 0;
    case ({
      addr[7:2], 2'b00
    })
      SgmRegId, SgmRegConfig, SgmRegCtrl, SgmRegStatus, SgmRegSticky, SgmRegIrqStatus, SgmRegIrqEnable,
          SgmRegCplInfo, SgmRegCplAddr, SgmRegCplCycles, SgmRegCplPop:
      return 1;
      default: return staging_index({addr[11:2], 2'b00}) >= 0;
    endcase
  endfunction

  function automatic sgm_desc_t staged_desc();
    sgm_desc_t d;
    d.left_base    = stage_m[0];
    d.left_stride  = stage_m[1];
    d.right_base   = stage_m[2];
    d.right_stride = stage_m[3];
    d.out_base     = stage_m[4];
    d.out_stride   = stage_m[5];
    d.width        = stage_m[6][15:0];
    d.height       = stage_m[6][31:16];
    d.ndisp        = stage_m[7][7:0];
    d.p1           = stage_m[7][14:8];
    d.p2           = stage_m[7][22:16];
    d.lr_max       = stage_m[7][25:24];
    d.lr_en        = stage_m[7][28];
    d.tag          = stage_m[8][15:0];
    return d;
  endfunction

  // Register value as it stands in the current cycle, before its edge
  function automatic logic [31:0] model_read(logic [11:0] addr, bit busy_now);
    logic     [7:0] offset = {addr[7:2], 2'b00};
    sgm_cpl_t       head = (cplq_m.size() > 0) ? cplq_m[0] : '0;
    int             index = staging_index({addr[11:2], 2'b00});
    if (!mapped(addr)) return '0;
    if (index >= 0) return stage_m[index];
    case (offset)
      SgmRegId:        return SgmIdValue;
      SgmRegConfig:    return {5'd0, 11'(MAX_WIDTH), 8'd0, 8'(MAX_DISP)};
      SgmRegStatus:    return {24'd0, 3'(cplq_m.size()), 3'(queue_m.size()), 1'b0, busy_now};
      SgmRegSticky:    return 32'(sticky_m);
      SgmRegIrqStatus: return 32'(irq_status_m);
      SgmRegIrqEnable: return 32'(irq_enable_m);
      SgmRegCplInfo:   return {cplq_m.size() > 0, 12'd0, head.result, head.tag};
      SgmRegCplAddr:   return head.fail_addr;
      SgmRegCplCycles: return head.cycles;
      default:         return '0;
    endcase
  endfunction

  int lost_m = 0;

  task automatic model_reset();
    if (busy_m) lost_m++;
    for (int i = 0; i < NumStaging; i++) stage_m[i] = '0;
    queue_m.delete();
    cplq_m.delete();
    busy_m        = 0;
    desc_check_m  = 0;
    sticky_m      = 0;
    irq_status_m  = '0;
    irq_enable_m  = '0;
    irq_pipe_m    = 0;
    job_aborted_m = 0;
    job_err_m     = 0;
    stop_seen_m   = 0;
  endtask

  initial begin
    model_reset();
    records_m              = 0;
    starts_m               = 0;
    cov_full_push_at_start = 0;
    cov_refused_push       = 0;
    cov_abort_start_cycle  = 0;
    cov_abort_record_cycle = 0;
    cov_abort_idle_queue   = 0;
    cov_abort_with_push    = 0;
    cov_abort_in_drain     = 0;
    cov_abort_with_error   = 0;
    cov_pop_with_record    = 0;
    cov_irq_set_and_clear  = 0;
    cov_late_error         = 0;
    for (int r = 0; r < 8; r++) result_count_m[r] = 0;
  end

  always @(posedge clk) begin
    bit              start_now;
    bit              exp_start;
    bit              busy_now;
    bit              cpl_nonempty;
    logic     [ 2:0] irq_set;
    result_e         exp_result;
    logic     [31:0] exp_addr;
    sgm_cpl_t        record;

    if (!rst_n) begin
      model_reset();
    end else begin
      start_now    = job.start;
      busy_now     = (busy_m && !job.cpl_valid) || start_now;
      cpl_nonempty = (cplq_m.size() > 0);
      irq_set      = '0;

      // Read data as of the first access cycle
      if (psel && penable && !pready) begin
        read_expect_m = model_read(paddr, busy_now);
      end

      // Interrupt, registered from the status of the cycle before
      if (irq !== irq_pipe_m) $fatal(1, "irq_o is %0b, expected %0b", irq, irq_pipe_m);
      irq_pipe_m = |(irq_status_m & irq_enable_m);

      // Shadow, one cycle after the start
      if (desc_check_m) begin
        if (job.desc !== job_desc_m) $fatal(1, "shadow descriptor differs from the pushed one");
        desc_check_m = 0;
      end

      // Start rule
      exp_start = !busy_m && (queue_m.size() > 0) && (cplq_m.size() < SgmCplDepth);
      if (start_now !== exp_start) begin
        $fatal(1, "job.start is %0b, expected %0b (busy %0b, queue %0d, records %0d)", start_now, exp_start,
               busy_m, queue_m.size(), cplq_m.size());
      end
      if (start_now) begin
        job_desc_m      = queue_m.pop_front();
        busy_m          = 1;
        job_start_m     = cyc;
        job_aborted_m   = 0;
        job_err_m       = 0;
        job_taken_m     = '0;
        job_dp_starts_m = 0;
        job_flushes_m   = 0;
        desc_check_m    = 1;
        stop_seen_m     = 0;
        starts_m++;
      end

      // Commands and datapath start
      for (int c = 0; c < NumCh; c++) begin
        if (cmd_valid[c] && cmd_ready[c]) begin
          if (!busy_m || start_now) $fatal(1, "command on channel %0d outside a job", c);
          if (!desc_valid(job_desc_m)) $fatal(1, "command on channel %0d for an invalid job", c);
          if (job_taken_m[c]) $fatal(1, "second command on channel %0d", c);
          if (cmd_word[c] !== expected_cmd(job_desc_m, c)) begin
            $fatal(1, "channel %0d command %p, expected %p", c, cmd_word[c], expected_cmd(job_desc_m, c));
          end
          job_taken_m[c] = 1'b1;
        end
      end
      if (ctl.start) begin
        if (job_taken_m != '1) $fatal(1, "datapath started before every command was taken");
        if (ctl.cfg !== expected_cfg(job_desc_m)) $fatal(1, "datapath configuration %p", ctl.cfg);
        job_dp_starts_m++;
      end
      if (busy_m && job_dp_starts_m > 0 && !ctl.start && ctl.cfg !== expected_cfg(job_desc_m)) begin
        $fatal(1, "datapath configuration changed during the job");
      end
      if (ctl.flush) job_flushes_m++;
      if (dma.stop) stop_seen_m = 1;

      // DMA error, taken by a job that has not failed yet
      if (dma.err_valid) begin
        if (busy_m && !start_now && !job.cpl_valid && !job_aborted_m && !job_err_m) begin
          job_err_m      = 1;
          job_err_cyc_m  = cyc;
          job_err_kind_m = dma.err_kind;
          job_err_addr_m = dma.err_addr;
        end else if (busy_m) begin
          cov_late_error++;
        end
      end

      // Completion record
      if (job.cpl_valid) begin
        if (!busy_m || start_now) $fatal(1, "completion record outside a job");
        if (job_aborted_m) begin
          exp_result = ResAborted;
          exp_addr   = '0;
        end else if (job_err_m) begin
          exp_result = (job_err_kind_m == DmaErrWindow) ? ResWinErr : ResBusErr;
          exp_addr   = job_err_addr_m;
        end else if (!desc_valid(job_desc_m)) begin
          exp_result = ResInvalid;
          exp_addr   = '0;
        end else begin
          exp_result = ResDone;
          exp_addr   = '0;
        end
        record = job.cpl;
        if (record.tag !== job_desc_m.tag)
          $fatal(1, "record tag %h, expected %h", record.tag, job_desc_m.tag);
        if (record.result !== exp_result) begin
          $fatal(1, "record result %s, expected %s (tag %h)", record.result.name(), exp_result.name(),
                 record.tag);
        end
        if (record.fail_addr !== exp_addr)
          $fatal(1, "record address %h, expected %h", record.fail_addr, exp_addr);
        if (record.cycles !== 32'(cyc - job_start_m + 1)) begin
          $fatal(1, "record cycles %0d, expected %0d", record.cycles, cyc - job_start_m + 1);
        end
        if (exp_result == ResInvalid && record.cycles != 32'(InvalidCycles)) begin
          $fatal(1, "invalid job took %0d cycles, expected %0d", record.cycles, InvalidCycles);
        end
        case (exp_result)
          ResDone: begin
            if (job_taken_m != '1 || job_dp_starts_m != 1 || job_flushes_m != 0 || stop_seen_m) begin
              $fatal(1, "done job: commands %b, starts %0d, flushes %0d, stop %0b", job_taken_m,
                     job_dp_starts_m, job_flushes_m, stop_seen_m);
            end
            irq_set[SgmIrqDone] = 1'b1;
          end
          ResInvalid: begin
            if (job_taken_m != '0 || job_dp_starts_m != 0 || job_flushes_m != 0 || stop_seen_m) begin
              $fatal(1, "invalid job: commands %b, starts %0d, flushes %0d", job_taken_m, job_dp_starts_m,
                     job_flushes_m);
            end
            irq_set[SgmIrqError] = 1'b1;
          end
          default: begin
            if (job_flushes_m != 1 || !stop_seen_m) begin
              $fatal(1, "failed job: flushes %0d, stop seen %0b", job_flushes_m, stop_seen_m);
            end
            if (exp_result == ResAborted) irq_set[SgmIrqAbort] = 1'b1;
            else irq_set[SgmIrqError] = 1'b1;
          end
        endcase
        cplq_m.push_back(record);
        last_record_m = record;
        records_m++;
        result_count_m[record.result]++;
        busy_m = 0;
      end

      // APB transfer ends
      if (psel && penable && pready) begin
        bit          in_map;
        bit          push;
        bit          abort;
        bit          refused;
        logic [ 7:0] offset;
        logic [31:0] mask;
        int          index;
        in_map  = mapped(paddr);
        offset  = {paddr[7:2], 2'b00};
        refused = 0;
        if (pwrite) begin
          index = staging_index({paddr[11:2], 2'b00});
          if (in_map && index >= 0) begin
            mask = (index == 7) ? 32'h137F_7FFF : (index == 8) ? 32'h0000_FFFF : 32'hFFFF_FFFF;
            for (int b = 0; b < 4; b++) begin
              if (pstrb[b]) stage_m[index][8*b+:8] = pwdata[8*b+:8];
            end
            stage_m[index] &= mask;
          end else if (in_map) begin
            case (offset)
              SgmRegCtrl: begin
                push  = pstrb[0] && pwdata[SgmCtrlPush];
                abort = pstrb[0] && pwdata[SgmCtrlAbort];
                if (abort) begin
                  if (queue_m.size() > 0 && !busy_m) cov_abort_idle_queue++;
                  if (push) cov_abort_with_push++;
                  if (start_now) cov_abort_start_cycle++;
                  if (job.cpl_valid) cov_abort_record_cycle++;
                  if (busy_m) begin
                    if (job_err_m && job_err_cyc_m == cyc) begin
                      job_err_m = 0;
                      cov_abort_with_error++;
                    end
                    if (job_err_m || job_aborted_m) cov_abort_in_drain++;
                    else job_aborted_m = 1;
                  end
                  queue_m.delete();
                end
                if (push) begin
                  if (!abort && queue_m.size() == SgmQueueDepth) begin
                    refused  = 1;
                    sticky_m = 1;
                    cov_refused_push++;
                  end else begin
                    if (start_now && queue_m.size() == SgmQueueDepth - 1 && !abort) cov_full_push_at_start++;
                    queue_m.push_back(staged_desc());
                  end
                end
              end
              SgmRegSticky: if (pstrb[0] && pwdata[0] && !refused) sticky_m = 0;
              SgmRegIrqStatus: begin
                if (pstrb[0]) begin
                  if ((pwdata[2:0] & irq_set) != '0) cov_irq_set_and_clear++;
                  irq_status_m &= ~pwdata[2:0];
                end
              end
              SgmRegIrqEnable: if (pstrb[0]) irq_enable_m = pwdata[2:0];
              SgmRegCplPop: begin
                if (cpl_nonempty) begin
                  void'(cplq_m.pop_front());
                  if (job.cpl_valid) cov_pop_with_record++;
                end
              end
              default: ;
            endcase
          end
          if (pslverr !== (!in_map || refused)) begin
            $fatal(1, "PSLVERR %0b on write to 0x%03h, expected %0b", pslverr, paddr, !in_map || refused);
          end
        end else begin
          if (pslverr !== !in_map) $fatal(1, "PSLVERR %0b on read of 0x%03h", pslverr, paddr);
          if (prdata !== read_expect_m) begin
            $fatal(1, "read 0x%03h returned %h, expected %h", paddr, prdata, read_expect_m);
          end
        end
      end
      irq_status_m |= irq_set;
    end
  end

  // ===========================================================================
  // Bus helpers
  // ===========================================================================
  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    u_apb.apb_write(addr, data, strb, ExpectAny);
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data);
    u_apb.apb_read(addr, data, ExpectAny);
  endtask

  task automatic stage(sgm_desc_t d);
    wr(12'(SgmRegLeftBase), d.left_base);
    wr(12'(SgmRegLeftStride), d.left_stride);
    wr(12'(SgmRegRightBase), d.right_base);
    wr(12'(SgmRegRightStride), d.right_stride);
    wr(12'(SgmRegOutBase), d.out_base);
    wr(12'(SgmRegOutStride), d.out_stride);
    wr(12'(SgmRegSize), {d.height, d.width});
    wr(12'(SgmRegMatch), {3'd0, d.lr_en, 2'd0, d.lr_max, 1'b0, d.p2, 1'b0, d.p1, d.ndisp});
    wr(12'(SgmRegTag), 32'(d.tag));
  endtask

  task automatic push();
    wr(12'(SgmRegCtrl), 32'h1);
  endtask

  task automatic abort(bit with_push = 0);
    wr(12'(SgmRegCtrl), with_push ? 32'h3 : 32'h2);
  endtask

  task automatic push_desc(sgm_desc_t d);
    stage(d);
    push();
  endtask

  // Several jobs that differ only in their tag, pushed two transfers apart
  task automatic push_tags(sgm_desc_t d, int count);
    stage(d);
    for (int i = 0; i < count; i++) begin
      if (i > 0) wr(12'(SgmRegTag), 32'(d.tag + 16'(i)));
      push();
    end
  endtask

  task automatic pop_record();
    logic [31:0] value;
    rd(12'(SgmRegCplInfo), value);
    rd(12'(SgmRegCplAddr), value);
    rd(12'(SgmRegCplCycles), value);
    wr(12'(SgmRegCplPop), 32'h0);
  endtask

  task automatic pop_all();
    while (cplq_m.size() > 0) pop_record();
  endtask

  // The model updates at the rising edge, so it is polled at the falling one
  task automatic wait_quiet();
    @(negedge clk);
    while (busy_m || queue_m.size() > 0) @(negedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Runs the queue dry, popping records so that the FIFO never stalls it
  task automatic drain_all();
    @(negedge clk);
    while (busy_m || queue_m.size() > 0) begin
      pop_all();
      @(negedge clk);
    end
    pop_all();
  endtask

  task automatic check_status();
    logic [31:0] value;
    rd(12'(SgmRegStatus), value);
    rd(12'(SgmRegIrqStatus), value);
    rd(12'(SgmRegSticky), value);
  endtask

  // Error report of the DMA stand-in, one cycle long
  task automatic inject_error(dma_err_e kind, logic [31:0] addr);
    @(negedge clk);
    err_inject = 1'b1;
    err_kind   = kind;
    err_addr   = addr;
    @(negedge clk);
    err_inject = 1'b0;
  endtask

  task automatic wait_commands_out();
    while (u_dma.active_q == '0) @(negedge clk);
  endtask

  // ===========================================================================
  // Descriptors
  // ===========================================================================
  function automatic sgm_desc_t make_desc(int width, int height, int ndisp, logic [15:0] tag);
    sgm_desc_t d;
    longint    frame_stride = ((width + 15) / 16) * 16;
    d.left_base    = 32'h1000_0000;
    d.left_stride  = frame_stride[31:0];
    d.right_base   = 32'h2000_0000;
    d.right_stride = frame_stride[31:0];
    d.out_base     = 32'h3000_0000;
    d.out_stride   = 32'(frame_stride * 2);
    d.width        = 16'(width);
    d.height       = 16'(height);
    d.ndisp        = 8'(ndisp);
    d.p1           = 7'd10;
    d.p2           = 7'd120;
    d.lr_max       = 2'd1;
    d.lr_en        = 1'b1;
    d.tag          = tag;
    return d;
  endfunction

  function automatic sgm_desc_t small_desc(logic [15:0] tag);
    return make_desc(64, 8, 32, tag);
  endfunction

  // Named descriptor cases: valid edges first, then one broken rule each
  localparam int NumCases = 37;

  function automatic sgm_desc_t case_desc(int k, output string name);
    sgm_desc_t d = make_desc(96, 12, 48, 16'(16'hC000 + k));
    int        maxw = MAX_WIDTH;
    case (k)
      0: name = "valid_small";
      1: begin
        name = "valid_largest_frame";
        d = make_desc(maxw, 4095, MAX_DISP, 16'(16'hC000 + k));
        d.left_base = 32'h0;
        d.right_base = 32'h0080_0000;
        d.out_base = 32'h0100_0000;
      end
      2: begin
        name = "valid_width_equals_ndisp";
        d = make_desc(32, 8, 32, 16'(16'hC000 + k));
      end
      3: begin
        name = "valid_ndisp_max";
        d = make_desc(maxw, 8, MAX_DISP, 16'(16'hC000 + k));
      end
      4: begin
        name = "valid_p2_equals_p1";
        d.p1 = 7'd1;
        d.p2 = 7'd1;
      end
      5: begin
        name = "valid_strides_at_minimum";
        d.left_stride = 32'd96;
        d.right_stride = 32'd96;
        d.out_stride = 32'd192;
      end
      6: begin
        name = "valid_buffers_end_at_top";
        d.left_base = 32'(Top - 96 * 12);
        d.right_base = 32'(Top - 96 * 12);
        d.out_base = 32'(Top - 192 * 12);
      end
      7: begin
        name = "valid_wide_strides";
        d.left_stride = 32'h0100_0000;
        d.right_stride = 32'h0080_0000;
        d.out_stride = 32'h0040_0000;
        d.left_base = 32'h0;
        d.right_base = 32'h0;
        d.out_base = 32'h0;
      end
      8: begin
        name = "ndisp_not_multiple_of_16";
        d.ndisp = 8'd40;
      end
      9: begin
        name = "ndisp_below_32";
        d.ndisp = 8'd16;
      end
      10: begin
        name = "ndisp_zero";
        d.ndisp = 8'd0;
      end
      11: begin
        name = "ndisp_above_max";
        d.ndisp = 8'(MAX_DISP + 16);
      end
      12: begin
        name = "ndisp_255";
        d.ndisp = 8'd255;
      end
      13: begin
        name = "width_below_ndisp";
        d.width = 16'd47;
      end
      14: begin
        name = "width_above_max";
        d = make_desc(maxw + 16, 8, 32, 16'(16'hC000 + k));
      end
      15: begin
        name = "width_ffff";
        d.width = 16'hFFFF;
      end
      16: begin
        name = "height_below_8";
        d.height = 16'd7;
      end
      17: begin
        name = "height_4096";
        d.height = 16'd4096;
      end
      18: begin
        name = "height_ffff";
        d.height = 16'hFFFF;
      end
      19: begin
        name = "p1_zero";
        d.p1 = 7'd0;
      end
      20: begin
        name = "p2_below_p1";
        d.p1 = 7'd20;
        d.p2 = 7'd19;
      end
      21: begin
        name = "left_base_unaligned";
        d.left_base += 32'd8;
      end
      22: begin
        name = "left_stride_unaligned";
        d.left_stride += 32'd4;
      end
      23: begin
        name = "right_base_unaligned";
        d.right_base += 32'd1;
      end
      24: begin
        name = "right_stride_unaligned";
        d.right_stride += 32'd2;
      end
      25: begin
        name = "out_base_unaligned";
        d.out_base += 32'd8;
      end
      26: begin
        name = "out_stride_unaligned";
        d.out_stride += 32'd8;
      end
      27: begin
        name = "left_stride_below_width";
        d.left_stride = 32'd80;
      end
      28: begin
        name = "right_stride_below_width";
        d.right_stride = 32'd80;
      end
      29: begin
        name = "out_stride_below_twice_width";
        d.out_stride = 32'd176;
      end
      30: begin
        name = "left_end_past_top";
        d.left_base = 32'(Top - 96 * 12 + 16);
      end
      31: begin
        name = "right_end_past_top";
        d.right_base = 32'(Top - 96 * 12 + 16);
      end
      32: begin
        name = "out_end_past_top";
        d.out_base = 32'(Top - 192 * 12 + 16);
      end
      33: begin
        name = "left_stride_product_past_33_bits";
        d.left_base = 32'h0;
        d.left_stride = 32'hFFFF_FFF0;
      end
      34: begin
        name = "right_stride_high_half";
        d.right_base = 32'h0;
        d.right_stride = 32'h8000_0000;
      end
      35: begin
        name = "out_end_far_past_top";
        d.out_base = 32'h10;
        d.out_stride = 32'h1555_5560;
      end
      default: begin
        name = "every_rule_broken";
        d.ndisp = 8'd1;
        d.width = 16'd0;
        d.height = 16'd0;
        d.p1 = 7'd0;
        d.left_base = 32'hFFFF_FFFF;
      end
    endcase
    return d;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic require(bit condition, string what);
    if (!condition) $fatal(1, "%s", what);
  endtask

  task automatic test_regs_access();
    logic [31:0] value;
    logic [11:0] staging[NumStaging] = '{
        12'h040,
        12'h044,
        12'h048,
        12'h04C,
        12'h050,
        12'h054,
        12'h058,
        12'h05C,
        12'h060
    };
    logic [11:0] holes[10] = '{
        12'h01C,
        12'h030,
        12'h034,
        12'h03C,
        12'h064,
        12'h0FC,
        12'h100,
        12'h400,
        12'h800,
        12'hFFC
    };

    // Reset values and constants
    for (int a = 0; a <= 12'h060; a += 4) rd(12'(a), value);
    rd(12'(SgmRegId), value);
    require(value == 32'h5347_534D, "ID value");
    rd(12'(SgmRegConfig), value);
    require(value[7:0] == 8'(MAX_DISP) && value[26:16] == 11'(MAX_WIDTH), "CONFIG fields");

    // Staging registers with every strobe pattern
    for (int r = 0; r < NumStaging; r++) begin
      for (int s = 0; s < 16; s++) begin
        wr(staging[r], $urandom(), 4'(s));
        rd(staging[r], value);
      end
      wr(staging[r], 32'hFFFF_FFFF);
      rd(staging[r], value);
    end
    rd(12'(SgmRegMatch), value);
    require(value == 32'h137F_7FFF, "MATCH reads only its fields");
    rd(12'(SgmRegTag), value);
    require(value == 32'h0000_FFFF, "TAG reads only its field");

    // Read-only and write-only registers
    wr(12'(SgmRegId), 32'h0);
    wr(12'(SgmRegConfig), 32'h0);
    wr(12'(SgmRegStatus), 32'hFFFF_FFFF);
    wr(12'(SgmRegCplInfo), 32'hFFFF_FFFF);
    wr(12'(SgmRegCplAddr), 32'hFFFF_FFFF);
    wr(12'(SgmRegCplCycles), 32'hFFFF_FFFF);
    wr(12'(SgmRegCplPop), 32'h1);
    wr(12'(SgmRegIrqEnable), 32'hFFFF_FFFF);
    wr(12'(SgmRegIrqStatus), 32'hFFFF_FFFF);
    wr(12'(SgmRegSticky), 32'hFFFF_FFFF);
    for (int a = 0; a <= 12'h060; a += 4) rd(12'(a), value);
    rd(12'(SgmRegIrqEnable), value);
    require(value == 32'h7, "IRQ_ENABLE holds three bits");
    wr(12'(SgmRegIrqEnable), 32'h5, 4'hE);
    rd(12'(SgmRegIrqEnable), value);
    require(value == 32'h7, "IRQ_ENABLE ignores a write without strobe 0");

    // Outside the map and unaligned byte lanes
    foreach (holes[h]) begin
      wr(holes[h], 32'hA5A5_A5A5);
      rd(holes[h], value);
    end
    rd(12'h042, value);
    wr(12'h047, 32'h1234_5678);
    rd(12'h044, value);
    require(value == 32'h1234_5678, "bits 1:0 of PADDR are ignored");

    // A CTRL write without strobe 0 does nothing
    push_desc(small_desc(16'h0001));
    wr(12'(SgmRegCtrl), 32'h3, 4'hE);
    repeat (4) @(posedge clk);
    require(starts_m == 1, "one job from one push");
    wait_quiet();
    pop_all();
    require(records_m == 1 && result_count_m[ResDone] == 1, "one done record");
  endtask

  task automatic test_single_job();
    logic [31:0] value;
    wr(12'(SgmRegIrqEnable), 32'h7);
    push_desc(small_desc(16'h0A01));
    wait_quiet();
    repeat (2) @(posedge clk);
    require(irq, "interrupt raised after a done job");
    rd(12'(SgmRegCplInfo), value);
    require(value == {1'b1, 12'd0, 3'(ResDone), 16'h0A01}, "CPL_INFO of the done job");
    rd(12'(SgmRegCplCycles), value);
    pop_record();
    rd(12'(SgmRegCplInfo), value);
    require(value == 32'h0, "empty FIFO reads zero");

    // A larger frame and a second job right after
    push_desc(make_desc(MAX_WIDTH, 4095, MAX_DISP, 16'h0A02));
    push_desc(make_desc(320, 9, 64, 16'h0A03));
    wait_quiet();
    pop_all();
    wr(12'(SgmRegIrqStatus), 32'h7);
    require(result_count_m[ResDone] == 3, "three done records");
  endtask

  task automatic test_invalid_cases();
    string     name;
    sgm_desc_t d;
    int        valid_count = 0;
    for (int k = 0; k < NumCases; k++) begin
      d = case_desc(k, name);
      $display("case %0d %s: %s", k, name, desc_valid(d) ? "valid" : "invalid");
      if (desc_valid(d)) valid_count++;
      require(desc_valid(d) == (k < 8), {"case table and rules disagree for ", name});
      push_desc(d);
      while (cplq_m.size() > 2) pop_record();
    end
    wait_quiet();
    pop_all();
    require(result_count_m[ResInvalid] == NumCases - 8 && result_count_m[ResDone] == 8,
            "every case ended with its expected result");
  endtask

  task automatic test_queue_full();
    logic [31:0] value;
    hold_done = 1'b1;
    push_desc(small_desc(16'h0B00));
    @(negedge clk);
    while (!busy_m) @(negedge clk);
    for (int i = 1; i <= SgmQueueDepth; i++) push_desc(small_desc(16'(16'h0B00 + i)));
    rd(12'(SgmRegStatus), value);
    require(value[4:2] == 3'd4 && value[0], "four queued and busy");
    push_desc(small_desc(16'h0BFF));
    require(u_apb.last_error, "push to a full queue refused");
    rd(12'(SgmRegSticky), value);
    require(value == 32'h1, "STICKY bit 0 set");
    wr(12'(SgmRegSticky), 32'h0);
    rd(12'(SgmRegSticky), value);
    wr(12'(SgmRegSticky), 32'h1);
    rd(12'(SgmRegSticky), value);
    require(value == 32'h0, "STICKY cleared by writing one");
    hold_done = 1'b0;
    wait_quiet();
    pop_all();
    require(records_m == 5 && result_count_m[ResDone] == 5, "five done records, the refused push dropped");
  endtask

  // A push at every offset around the start of a queued job, with the queue full
  task automatic test_push_at_start_sweep();
    done_delay  = 2;
    done_jitter = 0;
    for (int offset = 0; offset < 16; offset++) begin
      hold_done = 1'b1;
      push_tags(small_desc(16'(16'h0C00 + 16 * offset)), SgmQueueDepth + 1);
      wait_commands_out();
      stage(small_desc(16'(16'h0CF0 + offset)));
      @(negedge clk);
      hold_done = 1'b0;
      repeat (offset) @(posedge clk);
      push();
      drain_all();
    end
    require(cov_full_push_at_start > 0, "no push met a start with a full queue");
    require(cov_refused_push > 0, "no push was refused");
  endtask

  task automatic test_cpl_full();
    logic [31:0] value;
    for (int i = 0; i < SgmCplDepth; i++) push_desc(small_desc(16'(16'h0D00 + i)));
    push_desc(small_desc(16'h0D05));
    push_desc(small_desc(16'h0D06));
    wait_quiet_records(SgmCplDepth);
    repeat (40) @(posedge clk);
    require(starts_m == SgmCplDepth && queue_m.size() == 2, "no start while the FIFO holds five");
    rd(12'(SgmRegStatus), value);
    require(value[7:5] == 3'd5 && value[4:2] == 3'd2 && !value[0], "STATUS with a full FIFO");
    pop_record();
    wait_quiet_records(SgmCplDepth);
    // A pop at every offset around the record of a job, one record waiting
    pop_all();
    done_delay = 6;
    push_desc(small_desc(16'h0D20));
    wait_quiet();
    for (int offset = 0; offset < 30; offset++) begin
      push_desc(small_desc(16'(16'h0D30 + offset)));
      @(negedge clk);
      while (!busy_m) @(negedge clk);
      repeat (offset) @(posedge clk);
      wr(12'(SgmRegCplPop), 32'h0);
      wait_quiet();
      while (cplq_m.size() > 1) pop_record();
    end
    pop_all();
    require(cov_pop_with_record > 0, "no pop met a record");
  endtask

  task automatic wait_quiet_records(int count);
    @(negedge clk);
    while (records_m < count || busy_m) @(negedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic test_irq();
    logic [31:0] value;
    // Causes without enable
    push_desc(small_desc(16'h0E00));
    wait_quiet();
    repeat (3) @(posedge clk);
    require(!irq, "no interrupt while disabled");
    wr(12'(SgmRegIrqEnable), 32'h1);
    repeat (3) @(posedge clk);
    require(irq, "interrupt once enabled");
    wr(12'(SgmRegIrqEnable), 32'h6);
    repeat (3) @(posedge clk);
    require(!irq, "masked again");
    wr(12'(SgmRegIrqStatus), 32'h1);
    rd(12'(SgmRegIrqStatus), value);
    require(value == 32'h0, "W1C clears DONE");

    // Error and abort causes
    push_desc(case_desc(8, dummy_name));
    wait_quiet();
    rd(12'(SgmRegIrqStatus), value);
    require(value == 32'h2, "ERROR cause of an invalid job");
    hold_done = 1'b1;
    push_desc(small_desc(16'h0E02));
    wait_commands_out();
    abort();
    hold_done = 1'b0;
    wait_quiet();
    rd(12'(SgmRegIrqStatus), value);
    require(value == 32'h6, "ABORT cause added");
    repeat (3) @(posedge clk);
    require(irq, "interrupt for error and abort");
    wr(12'(SgmRegIrqStatus), 32'h2);
    wr(12'(SgmRegIrqStatus), 32'h4);
    repeat (3) @(posedge clk);
    require(!irq, "interrupt drops after the causes are cleared");
    pop_all();

    // A clear at every offset around a record: the set wins
    wr(12'(SgmRegIrqEnable), 32'h7);
    for (int offset = 0; offset < 16; offset++) begin
      done_delay  = 6;
      done_jitter = 0;
      push_desc(small_desc(16'(16'h0E10 + offset)));
      @(negedge clk);
      while (!busy_m) @(negedge clk);
      repeat (offset) @(posedge clk);
      wr(12'(SgmRegIrqStatus), 32'h7);
      wait_quiet();
      rd(12'(SgmRegIrqStatus), value);
      pop_all();
      wr(12'(SgmRegIrqStatus), 32'h7);
    end
    require(cov_irq_set_and_clear > 0, "no clear met the set of its cause");
  endtask

  string dummy_name;

  task automatic test_abort_idle();
    logic [31:0] value;
    // Empty queue, no job
    abort();
    repeat (4) @(posedge clk);
    require(records_m == 0, "an idle abort writes no record");
    // Queue held back by a full completion FIFO
    for (int i = 0; i < SgmCplDepth; i++) push_desc(small_desc(16'(16'h0F00 + i)));
    wait_quiet_records(SgmCplDepth);
    push_desc(small_desc(16'h0F10));
    push_desc(small_desc(16'h0F11));
    rd(12'(SgmRegStatus), value);
    require(value[4:2] == 3'd2, "two queued behind the full FIFO");
    abort();
    rd(12'(SgmRegStatus), value);
    require(value[4:2] == 3'd0 && !value[0], "idle abort empties the queue");
    pop_all();
    repeat (10) @(posedge clk);
    require(records_m == SgmCplDepth && starts_m == SgmCplDepth,
            "no record and no start from the idle abort");
    require(cov_abort_idle_queue > 0, "idle abort with a queue not hit");
    // Abort and push in one write while idle: the push runs
    abort(1);
    wait_quiet();
    require(records_m == SgmCplDepth + 1, "the pushed job ran");
    pop_all();
  endtask

  // An abort at every offset from the start of a job to past its record and
  // into the start of the next queued job
  task automatic test_abort_sweep();
    string name;
    done_delay  = 12;
    done_jitter = 0;
    for (int offset = 0; offset < 44; offset++) begin
      push_tags(small_desc(16'(16'h1000 + 4 * offset)), 3);
      @(negedge clk);
      while (!busy_m) @(negedge clk);
      repeat (offset) @(posedge clk);
      abort();
      wait_quiet();
      pop_all();
    end
    // Invalid jobs, aborted while they are checked
    for (int offset = 0; offset < 10; offset++) begin
      push_desc(case_desc(9, name));
      @(negedge clk);
      while (!busy_m) @(negedge clk);
      repeat (offset) @(posedge clk);
      abort();
      wait_quiet();
      pop_all();
    end
    require(cov_abort_record_cycle > 0, "no abort met a record");
    require(cov_abort_start_cycle > 0, "no abort met a start");
    require(result_count_m[ResAborted] > 0 && result_count_m[ResDone] > 0, "both outcomes of the sweep");
    require(result_count_m[ResInvalid] > 0, "an invalid job ended before its abort");
  endtask

  task automatic test_abort_with_push();
    logic [31:0] value;
    hold_done = 1'b1;
    push_desc(small_desc(16'h1200));
    for (int i = 1; i <= SgmQueueDepth; i++) push_desc(small_desc(16'(16'h1200 + i)));
    wait_commands_out();
    stage(small_desc(16'h12AA));
    abort(1);
    require(!u_apb.last_error, "push with abort accepted into the emptied queue");
    rd(12'(SgmRegStatus), value);
    require(value[4:2] == 3'd1, "one queued after push with abort");
    hold_done = 1'b0;
    wait_quiet();
    require(records_m == 2 && result_count_m[ResAborted] == 1 && result_count_m[ResDone] == 1,
            "aborted record, then the pushed job");
    require(last_record_m.tag == 16'h12AA, "the pushed job ran last");
    pop_all();
    require(cov_abort_with_push > 0, "push with abort not hit");
  endtask

  task automatic test_errors();
    done_delay   = 30;
    done_jitter  = 0;
    drain_cycles = 9;

    // Bus error, then a window error, each with a queued job behind it
    push_desc(small_desc(16'h1300));
    push_desc(small_desc(16'h1301));
    wait_commands_out();
    repeat (3) @(posedge clk);
    inject_error(DmaErrBus, 32'h1000_0040);
    wait_quiet_records(2);
    wait_quiet();
    require(result_count_m[ResBusErr] == 1 && result_count_m[ResDone] == 1, "bus error, queue kept");
    pop_all();

    push_desc(small_desc(16'h1302));
    wait_commands_out();
    inject_error(DmaErrWindow, 32'h3000_1000);
    // Later errors of the same job are ignored
    repeat (2) @(posedge clk);
    inject_error(DmaErrBus, 32'hDEAD_BEE0);
    inject_error(DmaErrWindow, 32'hDEAD_BEF0);
    wait_quiet();
    require(result_count_m[ResWinErr] == 1, "window error");
    require(cov_late_error > 0, "later error not seen");
    pop_all();

    // Sweep the abort against the error until both land in one cycle
    for (int lead = 0; lead < 6; lead++) begin
      push_desc(small_desc(16'(16'h1310 + lead)));
      wait_commands_out();
      fork
        begin
          repeat (lead) @(negedge clk);
          inject_error(DmaErrBus, 32'h2000_0200);
        end
        abort();
      join
      wait_quiet();
      pop_all();
    end
    require(cov_abort_with_error > 0, "abort and error never met in one cycle");

    // An abort while the error drains has no further effect
    drain_cycles = 30;
    push_desc(small_desc(16'h1320));
    wait_commands_out();
    inject_error(DmaErrBus, 32'h1000_0400);
    repeat (4) @(posedge clk);
    abort();
    abort();
    wait_quiet();
    require(last_record_m.result == ResBusErr && last_record_m.fail_addr == 32'h1000_0400,
            "first error kept through a later abort");
    require(cov_abort_in_drain > 0, "abort during a drain not hit");
    pop_all();

    // Errors between jobs are dropped
    inject_error(DmaErrBus, 32'h0BAD_0000);
    push_desc(small_desc(16'h1330));
    wait_quiet();
    require(last_record_m.result == ResDone, "job after a stray error");
    pop_all();
  endtask

  // A bus error reported one and two cycles after the last done pulse of a
  // job must still end it BUS_ERROR.
  task automatic test_error_after_done();
    done_delay  = 5;
    done_jitter = 0;
    for (int lag = 1; lag <= 2; lag++) begin
      late_error_lag = lag;
      push_desc(small_desc(16'(16'h1500 + lag)));
      wait_quiet();
      require(last_record_m.result == ResBusErr && last_record_m.fail_addr == 32'h3000_0F00,
              "error after the last done ends the job BUS_ERROR");
      pop_all();
    end
    late_error_lag = 0;
    push_desc(small_desc(16'h1510));
    wait_quiet();
    require(last_record_m.result == ResDone, "done job after the late errors");
    pop_all();
  endtask

  task automatic test_random_traffic();
    string     name;
    sgm_desc_t d;
    int        action;
    for (int round = 0; round < 120; round++) begin
      action = $urandom_range(9);
      if (action < 5) begin
        d = ($urandom_range(3) == 0) ? case_desc($urandom_range(NumCases - 1), name) : small_desc(16'(round));
        d.tag = 16'(16'h2000 + round);
        push_desc(d);
      end else if (action == 5) begin
        abort($urandom_range(1));
      end else if (action == 6 || action == 7) begin
        pop_record();
      end else if (action == 8 && busy_m && u_dma.active_q != '0) begin
        inject_error(($urandom_range(1) == 0) ? DmaErrBus : DmaErrWindow, $urandom() & 32'hFFFF_FFF0);
      end else begin
        check_status();
      end
      repeat ($urandom_range(8)) @(posedge clk);
    end
    drain_all();
    $display("random traffic: %0d records, %0d refused pushes, %0d later errors", records_m,
             cov_refused_push, cov_late_error);
    require(records_m > 20, "random traffic ran jobs");
  endtask

  task automatic test_reset();
    logic [31:0] value;
    wr(12'(SgmRegIrqEnable), 32'h7);
    hold_done = 1'b1;
    push_desc(small_desc(16'h1400));
    push_desc(small_desc(16'h1401));
    wait_commands_out();
    u_apb.allow_abort = 1'b1;
    fork
      begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      wr(12'(SgmRegLeftBase), 32'h1234_5670);
    join
    u_apb.allow_abort = 1'b0;
    hold_done = 1'b0;
    @(posedge clk);
    for (int a = 0; a <= 12'h060; a += 4) rd(12'(a), value);
    rd(12'(SgmRegStatus), value);
    require(value == 32'h0, "STATUS clear after reset");
    rd(12'(SgmRegIrqEnable), value);
    require(value == 32'h0, "IRQ_ENABLE clear after reset");
    require(!dma.stop && cmd_valid == '0 && !irq, "outputs quiet after reset");
    push_desc(small_desc(16'h1410));
    wait_quiet();
    pop_all();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  string test_name;
  string seed_name;

  initial begin
    random_ready   = 1'b0;
    block_ready    = 1'b0;
    done_delay     = 4;
    done_jitter    = 0;
    hold_done      = 1'b0;
    drain_cycles   = 3;
    err_inject     = 1'b0;
    err_kind       = DmaErrNone;
    err_addr       = '0;
    late_error_lag = 0;
    rst_n          = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test= given");
    if ($value$plusargs("seed_name=%s", seed_name)) begin
      int unsigned seed = 0;
      foreach (seed_name[i]) seed = seed * 31 + seed_name[i];
      void'($urandom(seed));
    end
    if ($test$plusargs("random_ready")) random_ready = 1'b1;
    void'($value$plusargs("done_delay=%d", done_delay));
    void'($value$plusargs("done_jitter=%d", done_jitter));

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    case (test_name)
      "regs_access":         test_regs_access();
      "single_job":          test_single_job();
      "invalid_cases":       test_invalid_cases();
      "queue_full":          test_queue_full();
      "push_at_start_sweep": test_push_at_start_sweep();
      "cpl_full":            test_cpl_full();
      "irq":                 test_irq();
      "abort_idle":          test_abort_idle();
      "abort_sweep":         test_abort_sweep();
      "abort_with_push":     test_abort_with_push();
      "errors":              test_errors();
      "error_after_done":    test_error_after_done();
      "random_traffic":      test_random_traffic();
      "reset":               test_reset();
      default:               $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (10) @(posedge clk);
    require(!busy_m && queue_m.size() == 0, "engine idle at the end");
    $display("test %s: %0d starts, %0d records (done %0d, invalid %0d, bus %0d, window %0d, aborted %0d)",
             test_name, starts_m, records_m, result_count_m[ResDone], result_count_m[ResInvalid],
             result_count_m[ResBusErr], result_count_m[ResWinErr], result_count_m[ResAborted]);
    require(starts_m == records_m + lost_m, "one record per started job, apart from jobs cut by reset");
    $display("TB PASS");
    $finish;
  end

endmodule
