// =============================================================================
// sgof_sgm_select_tb.sv : stereo select unit testbench
// =============================================================================

module sgof_sgm_select_tb #(
    parameter int unsigned MAX_WIDTH = 320,
    parameter int unsigned MAX_DISP  = 128
);

  import sgof_pkg::DimW;
  import sgof_pkg::WrCredits;
  import sgof_sgm_pkg::*;

  localparam int unsigned MaxErrorsShown = 20;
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
  sgof_sgm_sum_if sum ();
  sgof_wr_if even_wr ();
  sgof_wr_if odd_wr ();

  sgof_sgm_select #(
      .MAX_DISP(MAX_DISP)
  ) dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ctl     (ctl),
      .in      (sum),
      .even_out(even_wr),
      .odd_out (odd_wr)
  );

  // Every word has a credit, so ready stays high and a credit returns the cycle after each word
  assign even_wr.ready = 1'b1;
  assign odd_wr.ready  = 1'b1;

  always @(posedge clk) begin
    even_wr.credit_ret <= rst_n && even_wr.valid;
    odd_wr.credit_ret  <= rst_n && odd_wr.valid;
  end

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
  int    min_den_one;
  int    min_lr_reject;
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

  string  job_dirs        [ $];
  job_t   job;
  int     sums            [];
  int     words           [];
  int     even_words      [ $];
  int     odd_words       [ $];
  longint job_steps;
  longint den_one_count;
  longint lr_reject_count;
  longint edge_count;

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
  // Output words from the sums
  // ---------------------------------------------------------------------------
  // The dump is recomputed from the sums, so that a wrong dump shows up here and not as a
  // design failure. The counts show which corners of the selection the case reached.
  task automatic check_dump();
    int width;
    int ndisp;
    int mismatches;
    int left[];
    int right[];
    width      = job.width;
    ndisp      = job.ndisp;
    mismatches = 0;
    left       = new[width];
    right      = new[width];
    for (int y = 0; y < job.height; y++) begin
      int offset[];
      offset = new[width];
      for (int x = 0; x < width; x++) begin
        int best;
        best = 0;
        for (int d = 1; d < ndisp; d++) begin
          if (sums[volume_index(y, x, d)] < sums[volume_index(y, x, best)]) best = d;
        end
        left[x]   = best;
        offset[x] = 0;
        if (best > 0 && best < ndisp - 1) begin
          int a;
          int b;
          int c;
          int den;
          int num;
          int quotient;
          a        = sums[volume_index(y, x, best-1)];
          b        = sums[volume_index(y, x, best)];
          c        = sums[volume_index(y, x, best+1)];
          den      = a + c - 2 * b;
          num      = a - c;
          quotient = (16 * ((num < 0) ? -num : num)) / den;
          if (den == 1) den_one_count++;
          offset[x] = (num < 0) ? -((quotient + 1) / 2) : (quotient + 1) / 2;
        end else begin
          edge_count++;
        end
      end
      for (int xr = 0; xr < width; xr++) begin
        int best;
        best = 0;
        for (int d = 1; d < ndisp && xr + d < width; d++) begin
          if (sums[volume_index(y, xr+d, d)] < sums[volume_index(y, xr+best, best)]) best = d;
        end
        right[xr] = best;
      end
      for (int x = 0; x < width; x++) begin
        int expected;
        int invalid;
        invalid = (left[x] > x);
        if (!invalid) begin
          int gap;
          gap = left[x] - right[x-left[x]];
          if (gap < 0) gap = -gap;
          if (gap > job.lr_max) begin
            lr_reject_count++;
            if (job.lr_en) invalid = 1;
          end
        end
        expected = invalid ? int'(InvalidWord) : 16 * left[x] + offset[x];
        if (expected != words[y*width+x]) begin
          if (mismatches < 5) begin
            $display("ERROR: expected.hex at y %0d x %0d holds %h, the sums give %h", y, x, words[y*width+x],
                     expected);
          end
          mismatches++;
        end
      end
    end
    if (mismatches > 0) begin
      errors += mismatches;
      $display("ERROR: %0d words of the dump disagree with the sums", mismatches);
    end
  endtask

  task automatic load_job(input string folder);
    read_desc(folder, job);
    read_hex({folder, "/sums.hex"}, job.width * job.height * job.ndisp, sums);
    read_hex({folder, "/expected.hex"}, job.width * job.height, words);
    foreach (sums[index]) begin
      if (sums[index] > 700) $fatal(1, "sums.hex value %0d above 700", sums[index]);
    end
    check_dump();
    job_steps = step_count(job);
    $display("info: job %s: %0dx%0d NDISP %0d LR %0d LR_MAX %0d, %0d steps", folder, job.width, job.height,
             job.ndisp, job.lr_en, job.lr_max, job_steps);
  endtask

  // ---------------------------------------------------------------------------
  // Word monitor
  // ---------------------------------------------------------------------------
  logic   words_expected;
  longint grace_end;
  longint even_seen;
  longint odd_seen;
  longint even_pixels_in;
  longint odd_pixels_in;
  longint in_flight_most;

  function automatic void check_word(input int channel, input logic [15:0] data, ref int queue[$],
                                     input longint seen);
    string name;
    name = channel ? "odd" : "even";
    if (!words_expected) begin
      fail($sformatf("%s word %h with no job under way", name, data));
    end else if (queue.size() == 0) begin
      fail($sformatf("%s word %h past the last pixel", name, data));
    end else begin
      int expected;
      expected = queue.pop_front();
      if (data !== 16'(expected)) begin
        fail($sformatf(
             "%s word %0d (y %0d x %0d) is %h, expected %h",
             name,
             seen,
             2 * (seen / job.width) + channel,
             seen % job.width,
             data,
             16'(expected)
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (sum.valid && sum.word.slot.first) begin
        if (sum.word.slot.row_b) odd_pixels_in++;
        else even_pixels_in++;
      end

      // Words in the two cycles after a flush are ignored, because the specification does not say
      // how many cycles the flush takes to reach the output.
      if ($isunknown(even_wr.valid) || $isunknown(odd_wr.valid)) begin
        fail("valid of a write channel is unknown");
      end else if (cycle > grace_end) begin
        if (even_wr.valid) begin
          check_word(0, even_wr.data[15:0], even_words, even_seen);
          even_seen++;
        end
        if (odd_wr.valid) begin
          check_word(1, odd_wr.data[15:0], odd_words, odd_seen);
          odd_seen++;
        end
      end

      if (even_pixels_in - even_seen > in_flight_most) in_flight_most = even_pixels_in - even_seen;
      if (odd_pixels_in - odd_seen > in_flight_most) in_flight_most = odd_pixels_in - odd_seen;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot schedule
  // ---------------------------------------------------------------------------
  function automatic sgm_sum_word_t junk_word();
    return sgm_sum_word_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      sum.valid <= 1'b0;
      sum.word  <= junk_word();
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
        sgm_sum_word_t word;
        sum_vec_t      lanes;
        for (int lane = 0; lane < int'(Lanes); lane++) begin
          lanes[lane] = SumW'(sums[volume_index(y, x, group*int'(Lanes)+lane)]);
        end
        word.slot.row_b    = row_b[0];
        word.slot.x        = DimW'(x);
        word.slot.group    = GroupW'(group);
        word.slot.first    = (group == 0);
        word.slot.last     = (group == groups - 1);
        word.slot.top_row  = (y == 0);
        word.slot.last_col = (x == job.width - 1);
        word.sum           = lanes;
        sum.valid <= 1'b1;
        sum.word  <= word;
      end else begin
        sum.valid <= 1'b0;
        sum.word  <= junk_word();
      end
    end
  endtask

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
    even_words.delete();
    odd_words.delete();
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        if (y % 2 == 0) even_words.push_back(words[y*job.width+x]);
        else odd_words.push_back(words[y*job.width+x]);
      end
    end
    even_seen      = 0;
    odd_seen       = 0;
    even_pixels_in = 0;
    odd_pixels_in  = 0;
    words_expected = 1'b1;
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

  // Row of held words plus pipeline depth
  function automatic int quiet_cycles();
    return job.width + 4 * job.ndisp + 200;
  endfunction

  task automatic run_job();
    start_job();
    drive_steps(job_steps);
    while (even_words.size() > 0 || odd_words.size() > 0) begin
      idle(1);
    end
    idle(quiet_cycles());
    words_expected = 1'b0;
    if (even_pixels_in + odd_pixels_in != longint'(job.width) * job.height) begin
      fail($sformatf("%0d pixels driven, %0d expected", even_pixels_in + odd_pixels_in, job.width * job.height
           ));
    end
  endtask

  // A job cut short by a flush, whose words stop being checked at the flush
  task automatic run_flushed_job();
    start_job();
    drive_steps((flush_at < job_steps) ? flush_at : job_steps);
    pulse_flush();
    words_expected = 1'b0;
    idle(quiet_cycles());
  endtask

  initial begin
    errors          = 0;
    grace_end       = -1;
    words_expected  = 1'b0;
    even_seen       = 0;
    odd_seen        = 0;
    even_pixels_in  = 0;
    odd_pixels_in   = 0;
    in_flight_most  = 0;
    den_one_count   = 0;
    lr_reject_count = 0;
    edge_count      = 0;
    max_cycles      = 64'd1 << 40;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "+case_dir is missing");
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "great_crested_grebe";
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 5;
    if (!$value$plusargs("repeats=%d", repeats)) repeats = 1;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = 0;
    if (!$value$plusargs("flush_between=%d", flush_between)) flush_between = 0;
    if (!$value$plusargs("min_den_one=%d", min_den_one)) min_den_one = 0;
    if (!$value$plusargs("min_lr_reject=%d", min_lr_reject)) min_lr_reject = 0;
    if (test_name != "case") $fatal(1, "unknown test %s", test_name);
    void'($urandom(name_hash(seed_name)));

    ctl.start = 1'b0;
    ctl.flush = 1'b0;
    ctl.cfg   = '0;
    sum.valid = 1'b0;
    sum.word  = '0;
    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    find_jobs();
    begin
      longint total;
      total = 0;
      foreach (job_dirs[index]) begin
        read_desc(job_dirs[index], job);
        total += step_count(job) * 2 * (job.ndisp / int'(Lanes)) * (100 + gap_pct * gap_max) / 100;
        total += quiet_cycles() + 2000;
      end
      total *= repeats + ((flush_at > 0) ? 1 : 0);
      if (!$value$plusargs("watchdog=%d", max_cycles)) max_cycles = 4 * total + 10000;
      $display("info: watchdog at %0d cycles", max_cycles);
    end

    // Quiet outputs before any job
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

    $display("info: %0d pixels with denominator one, %0d at an end of the disparity range", den_one_count,
             edge_count);
    $display("info: %0d pixels fail the left-right check, enabled or not", lr_reject_count);
    $display("info: at most %0d words in flight per channel, %0d cycles", in_flight_most, cycle);
    if (in_flight_most > WrCredits) begin
      fail($sformatf("%0d words in flight on one channel, the credit is %0d", in_flight_most, WrCredits));
    end
    if (den_one_count < min_den_one) begin
      fail($sformatf("%0d pixels with denominator one, the test needs %0d", den_one_count, min_den_one));
    end
    if (lr_reject_count < min_lr_reject) begin
      fail($sformatf(
           "%0d pixels fail the left-right check, the test needs %0d", lr_reject_count, min_lr_reject));
    end
    if (even_seen + odd_seen == 0) fail("no word was checked");
    if (errors == 0) begin
      $display("TB PASS");
    end else begin
      $display("TB FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
