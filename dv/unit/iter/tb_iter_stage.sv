// =============================================================================
// tb_iter_stage.sv : single Jacobi stage against the reference
// =============================================================================

module tb_iter_stage
  import sgof_pkg::*;
  import tb_iter_ref_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1920
);

  localparam longint MaxCycles = 4_000_000;

  logic               clk_i;
  logic               rst_ni;
  logic   [IterW-1:0] iteration;
  longint             cycle;

  sgof_pass_if pass ();
  sgof_beat_if beat_in ();
  sgof_beat_if beat_out ();

  sgof_iter_stage #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pass       (pass),
      .iteration_i(iteration),
      .in         (beat_in),
      .out        (beat_out)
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
  // Pass driver and checker
  // ---------------------------------------------------------------------------
  int     width;
  int     height;
  int     gap_percent;
  int     passes;
  int     flush_first;
  string  scene;
  string  seed_name;
  longint checked;

  task automatic start_pass(int pass_width, int pass_height);
    @(negedge clk_i);
    pass.cfg        = '0;
    pass.cfg.kind   = PassFirst;
    pass.cfg.width  = DimW'(pass_width);
    pass.cfg.height = DimW'(pass_height);
    pass.start      = 1'b1;
    @(negedge clk_i);
    pass.start = 1'b0;
  endtask

  // Drives beats until `limit` are sent, checks every output beat against
  // the expected flow and records. With flush_at >= 0 the pass is cut there.
  task automatic run_pass(tb_rng rng, ref int u_exp[], ref int v_exp[], ref int u[], ref int v[],
                          ref logic [63:0] rec[], input int flush_at, input bit check);
    int pixels;
    int total;
    int sent;
    int received;
    int idle;
    bit flushed;
    pixels   = width * height;
    flushed  = 1'b0;
    total    = pixels + 2 * (width + 1);
    sent     = 0;
    received = 0;
    idle     = 0;
    while (idle < 60) begin
      @(negedge clk_i);

      // Output beat
      if (beat_out.valid && flushed) begin
        $fatal(1, "output beat after flush at cycle %0d", cycle);
      end
      if (beat_out.valid && check) begin
        if (received < pixels) begin
          if (beat_out.beat.pad) begin
            $fatal(1, "pixel %0d left as a pad", received);
          end
          if (beat_out.beat.flow.u !== 16'(u_exp[received])
              || beat_out.beat.flow.v !== 16'(v_exp[received])) begin
            $fatal(1, "pixel %0d (x %0d, y %0d): flow u %0d v %0d, expected u %0d v %0d", received,
                   received % width, received / width, $signed(beat_out.beat.flow.u),
                   $signed(beat_out.beat.flow.v), u_exp[received], v_exp[received]);
          end
          if (beat_out.beat.rec !== rec[received]) begin
            $fatal(1, "pixel %0d: record %h, expected %h", received, beat_out.beat.rec, rec[received]);
          end
          checked++;
        end else if (!beat_out.beat.pad) begin
          $fatal(1, "beat %0d after the last pixel is not a pad", received);
        end
        received++;
      end

      // Flush
      if (sent == flush_at) begin
        pass.flush    = 1'b1;
        beat_in.valid = 1'b0;
        @(negedge clk_i);
        pass.flush = 1'b0;
        sent       = total;
        flushed    = 1'b1;
        continue;
      end

      // Input beat
      if (sent < total && !rng.chance(gap_percent)) begin
        beat_in.valid = 1'b1;
        if (sent < pixels) begin
          beat_in.beat.pad    = 1'b0;
          beat_in.beat.flow.u = 16'(u[sent]);
          beat_in.beat.flow.v = 16'(v[sent]);
          beat_in.beat.rec    = rec[sent];
        end else begin
          beat_in.beat.pad  = 1'b1;
          beat_in.beat.flow = flow_word_t'(rng.next());
          beat_in.beat.rec  = rng.next();
        end
        sent++;
      end else begin
        beat_in.valid = 1'b0;
      end
      if (sent == total && !beat_in.valid) begin
        idle++;
      end
    end
    if (check && received != total - (width + 1)) begin
      $fatal(1, "%0d beats left the stage, expected %0d", received, total - (width + 1));
    end
  endtask

  initial begin
    int           u    [];
    int           v    [];
    int           u_exp[];
    int           v_exp[];
    logic  [63:0] rec  [];
    tb_rng        rng;

    if (!$value$plusargs("width=%d", width)) width = 17;
    if (!$value$plusargs("height=%d", height)) height = 16;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("passes=%d", passes)) passes = 2;
    if (!$value$plusargs("flush=%d", flush_first)) flush_first = 0;
    if (!$value$plusargs("scene=%s", scene)) scene = "random_field";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "little_grebe";
    if (width < 16 || width > int'(MAX_WIDTH) || height < 16) begin
      $fatal(1, "width %0d or height %0d outside the tested range", width, height);
    end

    rng           = new(seed_of(seed_name));
    checked       = 0;
    pass.start    = 1'b0;
    pass.flush    = 1'b0;
    pass.cfg      = '0;
    beat_in.valid = 1'b0;
    beat_in.beat  = '0;
    iteration     = '0;
    rst_ni        = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int pass_index = 0; pass_index < passes; pass_index++) begin
      int k;
      if (!make_scene(scene, width, height, rng, u, v, rec)) begin
        $fatal(1, "unknown scene %s", scene);
      end
      k         = int'(rng.range(1, MaxIters));
      iteration = IterW'(k);
      jacobi(width, height, k, u, v, rec, u_exp, v_exp);
      if (scene == "flat_region" && (u_exp != u || v_exp != v)) begin
        $fatal(1, "reference moved a flat region");
      end
      if (scene == "smooth_ramp" && u_exp == u) begin
        $fatal(1, "reference left the smooth ramp unchanged");
      end

      // Cut pass, then the checked pass
      if (flush_first != 0) begin
        start_pass(width, height);
        run_pass(rng, u_exp, v_exp, u, v, rec, int'(rng.range(width + 2, 3 * width)), 1'b0);
      end
      start_pass(width, height);
      run_pass(rng, u_exp, v_exp, u, v, rec, -1, 1'b1);
      $display("pass %0d: scene %s width %0d height %0d iteration %0d gaps %0d%%: ok", pass_index, scene,
               width, height, k, gap_percent);
    end

    if (checked != longint'(passes) * width * height) begin
      $fatal(1, "checked %0d pixels, expected %0d", checked, passes * width * height);
    end
    $display("reference %s", cover_text());
    $display("TB PASS");
    $finish;
  end

endmodule
