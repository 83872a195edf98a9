// =============================================================================
// tb_iter_props.sv : random passes for the order and window assertions
// =============================================================================

module tb_iter_props
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 16,
    parameter int unsigned NUM_STAGES = 2
);

  localparam longint MaxCycles = 2_000_000;

  logic   clk_i;
  logic   rst_ni;
  logic   credit_ok;
  logic   credit_take;
  longint cycle;

  sgof_pass_if pass ();
  sgof_beat_if beat_in ();
  sgof_stream_if flow_in ();
  sgof_stream_if rec_in ();
  sgof_wr_if flow_out ();

  sgof_iter #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pass              (pass),
      .in                (beat_in),
      .flow_in           (flow_in),
      .rec_in            (rec_in),
      .flow_out          (flow_out),
      .flow_credit_ok_i  (credit_ok),
      .flow_credit_take_o(credit_take)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  initial cycle = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Write counter
  // ---------------------------------------------------------------------------
  int written;

  always @(posedge clk_i) begin
    if (pass.start) begin
      written <= 0;
    end else if (flow_out.valid) begin
      written <= written + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  int width;
  int height;
  int passes;
  int gap_percent;
  int credit_percent;
  int flush_percent;
  string seed_name;
  int checked;

  // FNV-1a of a readable seed name
  function automatic int unsigned seed_of(string name);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h0000_0100_0000_01b3;
    end
    return hash[31:0] ^ hash[63:32];
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  task automatic start_pass(pass_kind_e kind, int active);
    @(negedge clk_i);
    pass.cfg               = '0;
    pass.cfg.kind          = kind;
    pass.cfg.width         = DimW'(width);
    pass.cfg.height        = DimW'(height);
    pass.cfg.active_stages = 4'(active);
    pass.cfg.iter_base     = IterW'($urandom_range(MaxIters - active));
    pass.start             = 1'b1;
    @(negedge clk_i);
    pass.start = 1'b0;
  endtask

  // Records carry the pixel index in their low bits, so no two match
  task automatic run_pass(bit later, int active, int flush_at);
    int pixels;
    int total;
    int sent;
    int flow_sent;
    int rec_sent;
    int cycles;
    int limit;
    bit flow_taken;
    bit rec_taken;
    pixels     = width * height;
    total      = pixels + active * (width + 1);
    sent       = 0;
    flow_sent  = 0;
    rec_sent   = 0;
    cycles     = 0;
    limit      = 8 * total + 200 * NUM_STAGES;
    flow_taken = 1'b0;
    rec_taken  = 1'b0;
    while (written < pixels) begin
      @(negedge clk_i);
      cycles++;
      if (cycles > limit) begin
        $fatal(1, "pass stalled with %0d of %0d flow words written", written, pixels);
      end

      if (cycles == flush_at) begin
        pass.flush    = 1'b1;
        beat_in.valid = 1'b0;
        flow_in.valid = 1'b0;
        rec_in.valid  = 1'b0;
        credit_ok     = 1'b0;
        @(negedge clk_i);
        pass.flush = 1'b0;
        repeat (4) @(negedge clk_i);
        return;
      end

      if (!later) begin
        beat_in.valid = (sent < total) && !chance(gap_percent);
        if (beat_in.valid) begin
          beat_in.beat.pad  = (sent >= pixels);
          beat_in.beat.flow = flow_word_t'($urandom());
          beat_in.beat.rec  = {$urandom(), 16'($urandom()), 16'(sent)};
          sent++;
        end
      end else begin
        if (flow_taken) begin
          flow_sent++;
        end
        if (rec_taken) begin
          rec_sent++;
        end
        if (!flow_in.valid || flow_taken) begin
          flow_in.valid = (flow_sent < pixels) && !chance(gap_percent);
          flow_in.data  = {32'($urandom()), 32'($urandom())};
          flow_in.eol   = (flow_sent % width) == width - 1;
          flow_in.eof   = flow_sent == pixels - 1;
        end
        if (!rec_in.valid || rec_taken) begin
          rec_in.valid = (rec_sent < pixels) && !chance(gap_percent);
          rec_in.data  = {$urandom(), 16'($urandom()), 16'(rec_sent)};
          rec_in.eol   = (rec_sent % width) == width - 1;
          rec_in.eof   = rec_sent == pixels - 1;
        end
        credit_ok = chance(credit_percent);

        // Handshakes seen after the inputs settle
        #1;
        flow_taken = flow_in.valid && flow_in.ready;
        rec_taken  = rec_in.valid && rec_in.ready;
      end
    end
    beat_in.valid = 1'b0;
    flow_in.valid = 1'b0;
    rec_in.valid  = 1'b0;
    credit_ok     = 1'b0;
    repeat (40 * NUM_STAGES) @(negedge clk_i);
    if (written != pixels) begin
      $fatal(1, "%0d flow words written, expected %0d", written, pixels);
    end
    checked++;
  endtask

  initial begin
    if (!$value$plusargs("width=%d", width)) width = 16;
    if (!$value$plusargs("height=%d", height)) height = 4;
    if (!$value$plusargs("passes=%d", passes)) passes = 12;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 25;
    if (!$value$plusargs("credit=%d", credit_percent)) credit_percent = 70;
    if (!$value$plusargs("flush=%d", flush_percent)) flush_percent = 20;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "grebe_wake";
    if (width < 2 || width > int'(MAX_WIDTH) || height < 1) begin
      $fatal(1, "frame %0d x %0d outside the tested range", width, height);
    end
    void'($urandom(seed_of(seed_name)));

    checked             = 0;
    pass.start          = 1'b0;
    pass.flush          = 1'b0;
    pass.cfg            = '0;
    beat_in.valid       = 1'b0;
    beat_in.beat        = '0;
    flow_in.valid       = 1'b0;
    flow_in.data        = '0;
    flow_in.eol         = 1'b0;
    flow_in.eof         = 1'b0;
    rec_in.valid        = 1'b0;
    rec_in.data         = '0;
    rec_in.eol          = 1'b0;
    rec_in.eof          = 1'b0;
    flow_out.ready      = 1'b1;
    flow_out.credit_ret = 1'b0;
    credit_ok           = 1'b0;
    rst_ni              = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int index = 0; index < passes; index++) begin
      bit later;
      int active;
      int flush_at;
      later    = chance(50);
      active   = int'($urandom_range(NUM_STAGES, 1));
      flush_at = chance(flush_percent) ? int'($urandom_range(4 * width * height, width + 2)) : -1;
      start_pass(later ? PassLater : PassFirst, active);
      run_pass(later, active, flush_at);
      $display("pass %0d: %0s, %0d of %0d stages, %0s", index, later ? "later" : "first", active, NUM_STAGES,
               (flush_at < 0) ? "complete" : "flushed");
    end

    // Closing start so the assertions count the last pass
    start_pass(PassNone, 0);
    repeat (4) @(negedge clk_i);

    if (checked == 0) begin
      $fatal(1, "no pass ran to its end");
    end
    $display("TB PASS");
    $finish;
  end

endmodule
