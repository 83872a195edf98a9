// =============================================================================
// sgof_sgm_agg_tb.sv : stereo aggregator unit testbench
// =============================================================================

module sgof_sgm_agg_tb #(
    parameter int unsigned MAX_WIDTH = 320,
    parameter int unsigned MAX_DISP  = 128
);

  import sgof_pkg::DimW;
  import sgof_sgm_pkg::*;

  localparam int unsigned MaxErrorsShown = 20;
  localparam int unsigned OperandMax = 255;
  localparam int unsigned FlushGrace = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint max_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
    if (cycle >= max_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  sgof_sgm_ctl_if ctl ();
  sgof_sgm_cost_if cost ();
  sgof_sgm_sum_if sum ();

  sgof_sgm_agg #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .ctl   (ctl),
      .in    (cost),
      .out   (sum)
  );

  // ---------------------------------------------------------------------------
  // Test options
  // ---------------------------------------------------------------------------
  string test_name;
  string case_dir;
  string seed_name;
  int    gap_pct;
  int    gap_max;
  int    repeats;
  int    flush_at;
  int    flush_between;
  int    min_wide;
  int    errors;

  // ---------------------------------------------------------------------------
  // Job data
  // ---------------------------------------------------------------------------
  typedef struct {
    int width;
    int height;
    int ndisp;
    int p1;
    int p2;
    int lr_en;
    int lr_max;
  } job_t;

  string  job_dirs   [ $];
  job_t   job;
  int     costs      [];
  int     sums       [];
  longint wide_count;
  longint job_steps;

  function automatic int unsigned name_hash(input string name);
    int unsigned hash;
    hash = 32'h811c_9dc5;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ int'(name[index])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  function automatic void fail(input string text);
    if (errors < MaxErrorsShown) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
    errors++;
  endfunction

  function automatic int volume_index(input int y, input int x, input int d);
    return (y * job.width + x) * job.ndisp + d;
  endfunction

  function automatic int step_count(input job_t item);
    int a_pixels;
    int b_pixels;
    a_pixels = ((item.height + 1) / 2) * item.width;
    b_pixels = (item.height / 2) * item.width;
    return (a_pixels > b_pixels + Skew) ? a_pixels : b_pixels + Skew;
  endfunction

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  function automatic int parse_number(input string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") begin
      return text.substr(2, text.len() - 1).atohex();
    end
    return text.atoi();
  endfunction

  task automatic find_jobs();
    int    handle;
    string line;
    string folder;
    handle = $fopen({case_dir, "/jobs.txt"}, "r");
    if (handle != 0) begin
      while ($fgets(
          line, handle
      ) != 0) begin
        if ($sscanf(line, "%s", folder) == 1 && folder.substr(0, 0) != "#") begin
          job_dirs.push_back({case_dir, "/", folder});
        end
      end
      $fclose(handle);
    end
    if (job_dirs.size() == 0) begin
      job_dirs.push_back(case_dir);
    end
  endtask

  task automatic read_desc(input string folder, output job_t item);
    int    handle;
    string line;
    string key;
    string value;
    int    found;
    item   = '{default: -1};
    handle = $fopen({folder, "/desc.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/desc.txt", folder);
    end
    while ($fgets(
        line, handle
    ) != 0) begin
      if ($sscanf(line, "%s %s", key, value) != 2) continue;
      case (key)
        "width":  item.width = parse_number(value);
        "height": item.height = parse_number(value);
        "ndisp":  item.ndisp = parse_number(value);
        "p1":     item.p1 = parse_number(value);
        "p2":     item.p2 = parse_number(value);
        "lr_en":  item.lr_en = parse_number(value);
        "lr_max": item.lr_max = parse_number(value);
        default:  ;
      endcase
    end
    $fclose(handle);
    found = (item.width > 0 && item.height > 0 && item.ndisp > 0 && item.p1 >= 0 && item.p2 >= 0
             && item.lr_en >= 0 && item.lr_max >= 0);
    if (!found) begin
      $fatal(1, "%s/desc.txt lacks a job field", folder);
    end
    if (item.ndisp > int'(MAX_DISP) || item.width > int'(MAX_WIDTH)) begin
      $fatal(1, "job %0dx%0d NDISP %0d does not fit the build", item.width, item.height, item.ndisp);
    end
  endtask

  task automatic read_hex(input string path, input int count, ref int values[]);
    int handle;
    int value;
    values = new[count];
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    for (int index = 0; index < count; index++) begin
      if ($fscanf(handle, "%h", value) != 1) begin
        $fatal(1, "%s holds %0d values, %0d expected", path, index, count);
      end
      values[index] = value;
    end
    if ($fscanf(handle, "%h", value) == 1) begin
      $fatal(1, "%s holds more than %0d values", path, count);
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Path sums from the costs
  // ---------------------------------------------------------------------------
  // The dump is recomputed from the costs, so that a wrong dump shows up here and not as a
  // design failure. The count of operands past 255 shows that saturation was exercised.
  task automatic check_dump();
    int previous[4][];
    int current [4][];
    int total   [];
    int ndisp;
    int width;
    int mismatches;
    ndisp      = job.ndisp;
    width      = job.width;
    mismatches = 0;
    total      = new[width * ndisp];
    for (int path = 0; path < 4; path++) begin
      previous[path] = new[width * ndisp];
      current[path]  = new[width * ndisp];
    end
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < width; x++) begin
        for (int path = 0; path < 4; path++) begin
          int qx;
          int outside;
          int minimum;
          case (path)
            0: begin
              qx      = x - 1;
              outside = (x == 0);
            end
            1: begin
              qx      = x - 1;
              outside = (x == 0 || y == 0);
            end
            2: begin
              qx      = x;
              outside = (y == 0);
            end
            default: begin
              qx      = x + 1;
              outside = (x == width - 1 || y == 0);
            end
          endcase
          minimum = 1 << 30;
          if (!outside) begin
            for (int d = 0; d < ndisp; d++) begin
              int term;
              term = (path == 0) ? current[0][qx*ndisp+d] : previous[path][qx*ndisp+d];
              if (term < minimum) minimum = term;
            end
          end
          for (int d = 0; d < ndisp; d++) begin
            int c;
            int best;
            int operand;
            c = costs[volume_index(y, x, d)];
            if (outside) begin
              current[path][x*ndisp+d] = c;
              continue;
            end
            best = (path == 0) ? current[0][qx*ndisp+d] : previous[path][qx*ndisp+d];
            if (d > 0) begin
              operand = ((path == 0) ? current[0][qx*ndisp+d-1] : previous[path][qx*ndisp+d-1]) + job.p1;
              if (operand > OperandMax) wide_count++;
              if (operand > OperandMax) operand = OperandMax;
              if (operand < best) best = operand;
            end
            if (d < ndisp - 1) begin
              operand = ((path == 0) ? current[0][qx*ndisp+d+1] : previous[path][qx*ndisp+d+1]) + job.p1;
              if (operand > OperandMax) wide_count++;
              if (operand > OperandMax) operand = OperandMax;
              if (operand < best) best = operand;
            end
            operand = minimum + job.p2;
            if (operand > OperandMax) wide_count++;
            if (operand > OperandMax) operand = OperandMax;
            if (operand < best) best = operand;
            current[path][x*ndisp+d] = c + best - minimum;
          end
        end
        for (int d = 0; d < ndisp; d++) begin
          int expected;
          expected = current[0][x*ndisp+d] + current[1][x*ndisp+d] + current[2][x*ndisp+d]
              + current[3][x*ndisp+d];
          if (expected != sums[volume_index(y, x, d)]) begin
            if (mismatches < 5) begin
              $display("ERROR: sums.hex at y %0d x %0d d %0d holds %0d, the costs give %0d", y, x, d,
                       sums[volume_index(y, x, d)], expected);
            end
            mismatches++;
          end
        end
      end
      for (int path = 0; path < 4; path++) begin
        previous[path] = current[path];
        current[path]  = new[width * ndisp];
      end
    end
    if (mismatches > 0) begin
      errors += mismatches;
      $display("ERROR: %0d sums of the dump disagree with the costs", mismatches);
    end
  endtask

  task automatic load_job(input string folder);
    read_desc(folder, job);
    read_hex({folder, "/costs.hex"}, job.width * job.height * job.ndisp, costs);
    read_hex({folder, "/sums.hex"}, job.width * job.height * job.ndisp, sums);
    foreach (costs[index]) begin
      if (costs[index] > int'(CostMax)) $fatal(1, "costs.hex value %0d above 48", costs[index]);
    end
    check_dump();
    job_steps = step_count(job);
    $display("info: job %s: %0dx%0d NDISP %0d P1 %0d P2 %0d, %0d steps", folder, job.width, job.height,
             job.ndisp, job.p1, job.p2, job_steps);
  endtask

  // ---------------------------------------------------------------------------
  // Slot monitor
  // ---------------------------------------------------------------------------
  typedef struct {
    longint    cycle;
    int        y;
    sgm_slot_t slot;
  } sent_t;

  sent_t  sent      [$];
  int     in_y;
  longint latency;
  longint slots_in;
  longint slots_out;
  longint grace_end;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctl.flush) begin
        sent.delete();
      end

      if (cost.valid) begin
        sent.push_back('{cycle: cycle, y: in_y, slot: cost.word.slot});
        slots_in++;
      end

      // Slots in the two cycles after a flush are ignored, because the specification does not say
      // how many cycles the flush takes to reach the output.
      if ($isunknown(sum.valid)) begin
        fail("out.valid is unknown");
      end else if (sum.valid && !(cycle <= grace_end && sent.size() == 0)) begin
        check_slot();
      end
    end
  end

  function automatic void check_slot();
    sent_t     head;
    sgm_slot_t slot;
    sum_vec_t  lanes;
    longint    delay;
    slot  = sum.word.slot;
    lanes = sum.word.sum;
    if (sent.size() == 0) begin
      fail($sformatf(
           "output slot row_b %0d x %0d group %0d with no slot in flight", slot.row_b, slot.x, slot.group));
      return;
    end
    head = sent.pop_front();
    slots_out++;
    delay = cycle - head.cycle;
    if (latency < 0) begin
      latency = delay;
      $display("info: latency %0d cycles", latency);
    end else if (delay != latency) begin
      fail($sformatf(
           "slot y %0d x %0d group %0d left after %0d cycles, the first of the job after %0d",
           head.y,
           head.slot.x,
           head.slot.group,
           delay,
           latency
           ));
    end
    if (slot !== head.slot) begin
      fail(
          $sformatf(
          "tag %h, expected %h (y %0d x %0d group %0d)", slot, head.slot, head.y, head.slot.x, head.slot.group
          ));
      return;
    end
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      int d;
      int expected;
      d        = int'(head.slot.group) * int'(Lanes) + lane;
      expected = sums[volume_index(head.y, int'(head.slot.x), d)];
      if (lanes[lane] !== SumW'(expected)) begin
        fail($sformatf(
             "S at y %0d x %0d d %0d is %0d, expected %0d", head.y, head.slot.x, d, lanes[lane], expected));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Slot schedule
  // ---------------------------------------------------------------------------
  function automatic sgm_cost_word_t junk_word();
    return sgm_cost_word_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      cost.valid <= 1'b0;
      cost.word  <= junk_word();
    end
  endtask

  task automatic drive_half(input int row_b, input int number, input int count);
    int groups;
    int x;
    int y;
    groups = job.ndisp / int'(Lanes);
    x      = (number >= 0) ? number % job.width : 0;
    y      = (number >= 0) ? 2 * (number / job.width) + row_b : 0;
    for (int group = 0; group < groups; group++) begin
      @(posedge clk);
      if (number >= 0 && number < count) begin
        sgm_cost_word_t word;
        word.slot.row_b    = row_b[0];
        word.slot.x        = DimW'(x);
        word.slot.group    = GroupW'(group);
        word.slot.first    = (group == 0);
        word.slot.last     = (group == groups - 1);
        word.slot.top_row  = (y == 0);
        word.slot.last_col = (x == job.width - 1);
        for (int lane = 0; lane < int'(Lanes); lane++) begin
          word.cost[lane] = CostW'(costs[volume_index(y, x, group*int'(Lanes)+lane)]);
        end
        cost.valid <= 1'b1;
        cost.word  <= word;
        in_y       <= y;
      end else begin
        cost.valid <= 1'b0;
        cost.word  <= junk_word();
      end
    end
  endtask

  // Steps run until stop_step, so that a flushed job can end early
  task automatic drive_steps(input longint stop_step);
    int a_pixels;
    int b_pixels;
    a_pixels = ((job.height + 1) / 2) * job.width;
    b_pixels = (job.height / 2) * job.width;
    for (int step = 0; step < stop_step; step++) begin
      if (gap_pct > 0 && int'($urandom_range(99, 0)) < gap_pct) begin
        idle(int'($urandom_range(gap_max, 1)));
      end
      drive_half(0, step, a_pixels);
      drive_half(1, step - int'(Skew), b_pixels);
    end
    idle(1);
  endtask

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  task automatic start_job();
    sgm_cfg_t cfg;
    cfg.width  = DimW'(job.width);
    cfg.height = DimW'(job.height);
    cfg.ndisp  = DispW'(job.ndisp);
    cfg.groups = GroupsW'(job.ndisp / int'(Lanes));
    cfg.p1     = PenaltyW'(job.p1);
    cfg.p2     = PenaltyW'(job.p2);
    cfg.lr_en  = job.lr_en[0];
    cfg.lr_max = LrMaxW'(job.lr_max);
    latency    = -1;
    @(posedge clk);
    ctl.cfg   <= cfg;
    ctl.start <= 1'b1;
    @(posedge clk);
    ctl.start <= 1'b0;
    idle(int'($urandom_range(4, 0)));
  endtask

  task automatic pulse_flush();
    @(posedge clk);
    ctl.flush <= 1'b1;
    @(posedge clk);
    ctl.flush <= 1'b0;
    grace_end = cycle + FlushGrace;
  endtask

  // Waits for every slot in flight, then watches a quiet output for longer than the latency
  task automatic drain();
    while (sent.size() > 0) begin
      idle(1);
    end
    idle((latency > 0) ? int'(2 * latency) + 32 : 64);
  endtask

  task automatic run_job();
    longint first_in;
    longint first_out;
    longint expected;
    first_in  = slots_in;
    first_out = slots_out;
    expected  = longint'(job.width) * job.height * (job.ndisp / int'(Lanes));
    start_job();
    drive_steps(job_steps);
    drain();
    if (slots_in - first_in != expected) begin
      fail($sformatf("%0d slots driven, %0d expected", slots_in - first_in, expected));
    end
    if (slots_out - first_out != expected) begin
      fail($sformatf("%0d slots left, %0d expected", slots_out - first_out, expected));
    end
  endtask

  // A job cut short by a flush, whose slots in flight are dropped at the flush
  task automatic run_flushed_job();
    start_job();
    drive_steps((flush_at < job_steps) ? flush_at : job_steps);
    pulse_flush();
    idle((latency > 0) ? int'(2 * latency) + 32 : 64);
  endtask

  initial begin
    errors     = 0;
    latency    = -1;
    grace_end  = -1;
    slots_in   = 0;
    slots_out  = 0;
    wide_count = 0;
    max_cycles = 64'd1 << 40;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "+case_dir is missing");
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "little_grebe";
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 5;
    if (!$value$plusargs("repeats=%d", repeats)) repeats = 1;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = 0;
    if (!$value$plusargs("flush_between=%d", flush_between)) flush_between = 0;
    if (!$value$plusargs("min_wide=%d", min_wide)) min_wide = 0;
    if (test_name != "case") $fatal(1, "unknown test %s", test_name);
    void'($urandom(name_hash(seed_name)));

    ctl.start  = 1'b0;
    ctl.flush  = 1'b0;
    ctl.cfg    = '0;
    cost.valid = 1'b0;
    cost.word  = '0;
    in_y       = 0;
    rst_n      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    find_jobs();
    begin
      longint total;
      total = 0;
      foreach (job_dirs[index]) begin
        read_desc(job_dirs[index], job);
        total += step_count(job) * 2 * (job.ndisp / int'(Lanes)) * (100 + gap_pct * gap_max) / 100 + 2000;
      end
      total *= repeats + ((flush_at > 0) ? 1 : 0);
      if (!$value$plusargs("watchdog=%d", max_cycles)) max_cycles = 4 * total + 10000;
      $display("info: watchdog at %0d cycles", max_cycles);
    end

    // Quiet output before any job
    idle(200);

    for (int round = 0; round < repeats; round++) begin
      foreach (job_dirs[index]) begin
        load_job(job_dirs[index]);
        if (flush_at > 0 && round == 0 && index == 0) begin
          run_flushed_job();
        end
        run_job();
        if (flush_between) pulse_flush();
      end
    end

    $display("info: %0d slots in, %0d out, %0d operands past %0d, %0d cycles", slots_in, slots_out,
             wide_count, OperandMax, cycle);
    if (wide_count < min_wide) begin
      fail($sformatf("%0d operands past %0d, the test needs %0d", wide_count, OperandMax, min_wide));
    end
    if (slots_out == 0) fail("no slot was checked");
    if (errors == 0) begin
      $display("TB PASS");
    end else begin
      $display("TB FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
