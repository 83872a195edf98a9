// =============================================================================
// sgof_sgm_formal_tb.sv : proof properties run in simulation
// =============================================================================

module sgof_sgm_formal_tb #(
    parameter int unsigned MAX_WIDTH = 320,
    parameter int unsigned MAX_DISP  = 128
);

  import sgof_pkg::DimW;
  import sgof_sgm_pkg::*;

  localparam int unsigned SumStep = 20;
  localparam int unsigned DrainClocks = 32;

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
  // Units under test, fed by one slot schedule
  // ---------------------------------------------------------------------------
  sgof_sgm_ctl_if ctl ();
  sgof_sgm_cost_if cost ();
  sgof_sgm_sum_if agg_sum ();
  sgof_sgm_sum_if sum ();
  sgof_wr_if even_out ();
  sgof_wr_if odd_out ();

  assign even_out.ready      = 1'b1;
  assign even_out.credit_ret = 1'b0;
  assign odd_out.ready       = 1'b1;
  assign odd_out.credit_ret  = 1'b0;

  sgof_sgm_agg #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) u_agg (
      .clk_i (clk),
      .rst_ni(rst_n),
      .ctl   (ctl),
      .in    (cost),
      .out   (agg_sum)
  );

  sgof_sgm_select #(
      .MAX_DISP(MAX_DISP)
  ) u_select (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ctl     (ctl),
      .in      (sum),
      .even_out(even_out),
      .odd_out (odd_out)
  );

  // ---------------------------------------------------------------------------
  // Options
  // ---------------------------------------------------------------------------
  int    width;
  int    height;
  int    ndisp;
  int    jobs;
  int    gap_pct;
  int    gap_max;
  int    flush_job;
  int    errors;
  string seed_name;

  function automatic int unsigned name_seed(input string name);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ int'(name[index])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // Disparity of the sum minimum at a pixel, never past x so the word is valid
  function automatic int pixel_disp(input int x, input int y);
    int disp;
    disp = (3 * x + 5 * y) % ndisp;
    return (disp > x) ? x : disp;
  endfunction

  // ---------------------------------------------------------------------------
  // Word check
  // ---------------------------------------------------------------------------
  int words     [2];
  int job_width;
  bit checking;

  always @(posedge clk) begin
    if (rst_n && checking) begin
      if (even_out.valid) begin
        check_word(0, int'(even_out.data[OutWordW-1:0]));
      end
      if (odd_out.valid) begin
        check_word(1, int'(odd_out.data[OutWordW-1:0]));
      end
    end
  end

  task automatic check_word(input int kind, input int word);
    int x;
    int y;
    int expected;
    x = words[kind] % job_width;
    y = 2 * (words[kind] / job_width) + kind;
    expected = 16 * pixel_disp(x, y);
    if (word != expected) begin
      errors++;
      if (errors <= 20) begin
        $error("%0s word %0d (x %0d, y %0d) is %04h, expected %04h", kind ? "odd" : "even", words[kind], x,
               y, word, expected);
      end
    end
    words[kind]++;
  endtask

  // ---------------------------------------------------------------------------
  // Slot schedule
  // ---------------------------------------------------------------------------
  task automatic idle();
    cost.valid = 1'b0;
    sum.valid  = 1'b0;
    @(posedge clk);
    #1;
  endtask

  task automatic send_slot(input bit row_b, input int pixel, input int group, input int groups);
    sgm_slot_t slot;
    sum_vec_t  lane_sums;
    int        x;
    int        y;
    int        disp;
    x              = pixel % job_width;
    y              = 2 * (pixel / job_width) + int'(row_b);
    disp           = pixel_disp(x, y);
    slot.row_b     = row_b;
    slot.x         = DimW'(x);
    slot.group     = GroupW'(group);
    slot.first     = (group == 0);
    slot.last      = (group == groups - 1);
    slot.top_row   = (y == 0);
    slot.last_col  = (x == job_width - 1);
    cost.valid     = 1'b1;
    cost.word.slot = slot;
    for (int lane = 0; lane < Lanes; lane++) begin
      int distance;
      cost.word.cost[lane] = CostW'($urandom_range(0, CostMax));
      distance             = 16 * group + lane - disp;
      distance             = (distance < 0) ? -distance : distance;
      lane_sums[lane]      = SumW'((SumStep * distance > 700) ? 700 : SumStep * distance);
    end
    sum.valid     = 1'b1;
    sum.word.slot = slot;
    sum.word.sum  = lane_sums;
    @(posedge clk);
    #1;
  endtask

  task automatic run_job(input int job, input int job_height, input bit flushed);
    int groups;
    int a_pixels;
    int b_pixels;
    int steps;
    int flush_step;

    groups = ndisp / Lanes;
    job_width = width;
    a_pixels = ((job_height + 1) / 2) * width;
    b_pixels = (job_height / 2) * width;
    steps = (a_pixels > b_pixels + Skew) ? a_pixels : b_pixels + Skew;
    flush_step = flushed ? $urandom_range(Skew, steps - 1) : steps;
    words = '{0, 0};
    checking = 1'b1;

    ctl.cfg = '{
        width: DimW'(width),
        height: DimW'(job_height),
        ndisp: DispW'(ndisp),
        groups: GroupsW'(groups),
        p1: PenaltyW'(10),
        p2: PenaltyW'(120),
        lr_en: 1'b0,
        lr_max: LrMaxW'(1)
    };
    ctl.start = 1'b1;
    idle();
    ctl.start = 1'b0;

    for (int step = 0; step < flush_step; step++) begin
      if ($urandom_range(0, 99) < gap_pct) begin
        repeat ($urandom_range(1, gap_max)) idle();
      end
      for (int group = 0; group < groups; group++) begin
        if (step < a_pixels) begin
          send_slot(1'b0, step, group, groups);
        end else begin
          idle();
        end
      end
      for (int group = 0; group < groups; group++) begin
        if (step >= Skew && step - Skew < b_pixels) begin
          send_slot(1'b1, step - Skew, group, groups);
        end else begin
          idle();
        end
      end
    end

    if (flushed) begin
      ctl.flush = 1'b1;
      idle();
      ctl.flush = 1'b0;
      checking  = 1'b0;
      repeat (DrainClocks) idle();
      $display("job %0d: flushed at step %0d of %0d", job, flush_step, steps);
      return;
    end

    while (words[0] < a_pixels || words[1] < b_pixels) begin
      idle();
    end
    repeat (DrainClocks) idle();
    if (words[0] != a_pixels || words[1] != b_pixels) begin
      errors++;
      $error("job %0d: %0d even and %0d odd words, expected %0d and %0d", job, words[0], words[1], a_pixels,
             b_pixels);
    end
    $display("job %0d: %0dx%0d at NDISP %0d, %0d steps, %0d words checked", job, width, job_height, ndisp,
             steps, words[0] + words[1]);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("width=%d", width)) width = 32;
    if (!$value$plusargs("height=%d", height)) height = 8;
    if (!$value$plusargs("ndisp=%d", ndisp)) ndisp = 32;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 2;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 3;
    if (!$value$plusargs("flush_job=%d", flush_job)) flush_job = -1;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "grebe_dive";
    void'($urandom(name_seed(seed_name)));
    errors = 0;
    max_cycles = 64'd4000 + 64'(jobs) * 64'((height + 2) * width * (ndisp / 8) * (100 + gap_pct * gap_max) / 100);

    if (width < ndisp || width > int'(MAX_WIDTH) || ndisp > int'(MAX_DISP) || ndisp % 16 != 0 || height < 8) begin
      $fatal(1, "job %0dx%0d at NDISP %0d is outside the build or the descriptor rules", width, height,
             ndisp);
    end

    rst_n     = 1'b0;
    ctl.start = 1'b0;
    ctl.flush = 1'b0;
    ctl.cfg   = '0;
    checking  = 1'b0;
    repeat (4) idle();
    rst_n = 1'b1;
    repeat (2) idle();

    for (int job = 0; job < jobs; job++) begin
      run_job(job, height + job % 2, job == flush_job);
    end

    repeat (4) idle();
    if (errors == 0) begin
      $display("TB PASS");
    end else begin
      $display("TB FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
