// =============================================================================
// tb_iter.sv : Jacobi stage array and head against the reference
// =============================================================================

module tb_iter
  import sgof_pkg::*;
  import tb_iter_ref_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 1920,
    parameter int unsigned NUM_STAGES = 8
);

  localparam longint MaxCycles = 8_000_000;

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
  // Route credit and the W0 buffer
  // ---------------------------------------------------------------------------
  // A later pass sees the router counter, gated at random by credit_percent,
  // and W0 holds WrCredits elements that drain at a rate changed in phases.
  // A first pass takes its credit in the gradient unit, so W0 never fills.
  // As in the router, the take and the return are registered on entry, the
  // counter reloads on the pass control seen through a register, and the
  // grant leaves a flop only while CreditSpare credits are left.
  int     credits;
  logic   route_clear;
  logic   route_take;
  logic   route_ret;
  bit     grant_gate;
  bit     grant_pass;
  int     fill;
  int     fill_peak;
  int     takes;
  int     rate;
  int     phase;
  int     dry;
  int     drain_fast;
  int     drain_low;
  int     slow_drain;
  int     min_rate;
  int     expect_dry;

  always @(posedge clk_i) begin
    int next;
    if (!rst_ni) begin
      route_clear <= 1'b0;
      route_take  <= 1'b0;
      route_ret   <= 1'b0;
      credits     <= int'(WrCredits);
      credit_ok   <= 1'b0;
    end else begin
      next = route_clear ? int'(WrCredits) : credits - int'(route_take) + int'(route_ret);
      if (next < 0 || next > int'(WrCredits)) begin
        $fatal(1, "credit count %0d outside 0 to %0d at cycle %0d", next, WrCredits, cycle);
      end
      route_clear <= pass.start || pass.flush;
      route_take  <= credit_take;
      route_ret   <= flow_out.credit_ret;
      credits     <= next;
      credit_ok   <= grant_pass && grant_gate && (next >= int'(CreditSpare));
    end
  end

  function automatic int drain_rate(tb_rng rng);
    if (rng.chance(slow_drain)) begin
      return rng.range(1, 3);
    end
    return rng.range(drain_low, drain_fast);
  endfunction

  // ---------------------------------------------------------------------------
  // Pass driver and checker
  // ---------------------------------------------------------------------------
  int     width;
  int     height;
  int     gap_percent;
  int     credit_percent;
  int     active_only;
  int     flush_first;
  bit     later;
  string  pass_kind;
  string  scene;
  string  seed_name;
  longint checked;

  task automatic start_pass(pass_kind_e kind, int active, int iter_base);
    @(negedge clk_i);
    pass.cfg               = '0;
    pass.cfg.kind          = kind;
    pass.cfg.width         = DimW'(width);
    pass.cfg.height        = DimW'(height);
    pass.cfg.active_stages = 4'(active);
    pass.cfg.iter_base     = IterW'(iter_base);
    pass.start             = 1'b1;
    grant_pass             = (kind == PassLater);
    fill                   = 0;
    fill_peak              = 0;
    takes                  = 0;
    dry                    = 0;
    @(negedge clk_i);
    pass.start = 1'b0;
  endtask

  // One pass. A first pass sends beats on `in` as the gradient unit does, a
  // later pass offers flow words and records on two streams with their own
  // gaps. With flush_at >= 0 the pass is flushed after that many cycles and no
  // flow word may follow.
  task automatic run_pass(tb_rng rng, int active, ref int u_exp[], ref int v_exp[], ref int u[], ref int v[],
                          ref logic [63:0] rec[], input int flush_at);
    int     pixels;
    int     total;
    int     sent;
    int     flow_sent;
    int     rec_sent;
    int     received;
    int     idle;
    int     cycles;
    int     drain;
    int     beats;
    int     flow_from;
    int     first_admit;
    int     last_admit;
    int     admitted;
    bit     take_before;
    bit     flushed;
    bit     flow_taken;
    bit     rec_taken;
    bit     settled;
    real    pixel_rate;
    pixels      = width * height;
    total       = pixels + active * (width + 1);
    flow_from   = active * (width + 1);
    sent        = 0;
    flow_sent   = 0;
    rec_sent    = 0;
    received    = 0;
    idle        = 0;
    cycles      = 0;
    beats       = 0;
    first_admit = 0;
    last_admit  = 0;
    admitted    = 0;
    take_before = 1'b0;
    flushed     = 1'b0;
    flow_taken  = 1'b0;
    rec_taken   = 1'b0;
    settled     = 1'b1;
    phase       = 0;
    drain       = 40 * NUM_STAGES + 100 + (later ? active * (width + 1) : 0);
    while (idle < drain || !settled) begin
      int  fill_before;
      bit  drained;
      @(negedge clk_i);
      cycles++;

      // Flow words into W0
      fill_before    = fill;
      flow_out.ready = !later || (fill_before < int'(WrCredits));
      if (flow_out.valid) begin
        if (flushed) begin
          $fatal(1, "flow word after flush at cycle %0d", cycle);
        end
        if (later && fill_before >= int'(WrCredits)) begin
          $fatal(1, "W0 overrun at cycle %0d: %0d elements buffered", cycle, fill_before);
        end
        if (later && takes <= received) begin
          $fatal(1, "flow word %0d reached W0 without a credit taken for it", received);
        end
        if (flush_at < 0) begin
          if (received >= pixels) begin
            $fatal(1, "more than %0d flow words", pixels);
          end
          if (flow_out.data !== {32'd0, 16'(v_exp[received]), 16'(u_exp[received])}) begin
            $fatal(1, "pixel %0d (x %0d, y %0d): word %h, expected u %0d v %0d", received, received % width,
                   received / width, flow_out.data, u_exp[received], v_exp[received]);
          end
          checked++;
        end
        received++;
        fill += int'(later);
      end

      // Drain, one credit back per element
      if (phase == 0) begin
        rate  = drain_rate(rng);
        phase = rng.range(100, 3000);
      end else begin
        phase--;
      end
      drained             = later && (fill_before > 0) && rng.chance(rate);
      fill                = fill - int'(drained);
      fill_peak           = (fill > fill_peak) ? fill : fill_peak;
      flow_out.credit_ret = drained;

      // Flush
      if (!flushed && cycles == flush_at) begin
        pass.flush          = 1'b1;
        beat_in.valid       = 1'b0;
        flow_in.valid       = 1'b0;
        rec_in.valid        = 1'b0;
        grant_gate          = 1'b0;
        flow_out.credit_ret = 1'b0;
        fill                = 0;
        @(negedge clk_i);
        pass.flush = 1'b0;
        flushed    = 1'b1;
        settled    = 1'b1;
        continue;
      end

      if (flushed) begin
        idle++;
        continue;
      end

      if (!later) begin
        // Beats from the gradient unit, pads after the pixels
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
      end else begin
        bit need;
        bit admit_expect;
        bit pad_expect;
        // Streams hold an element until it is taken
        if (flow_taken) begin
          flow_sent++;
        end
        if (rec_taken) begin
          rec_sent++;
        end
        if (!flow_in.valid || flow_taken) begin
          flow_in.valid = (flow_sent < pixels) && !rng.chance(gap_percent);
          flow_in.data  = rng.next();
          if (flow_in.valid) begin
            flow_in.data = {32'd0, 16'(v[flow_sent]), 16'(u[flow_sent])};
          end
          flow_in.eol = (flow_sent % width) == width - 1;
          flow_in.eof = flow_sent == pixels - 1;
        end
        if (!rec_in.valid || rec_taken) begin
          rec_in.valid = (rec_sent < pixels) && !rng.chance(gap_percent);
          rec_in.data  = rng.next();
          if (rec_in.valid) begin
            rec_in.data = rec[rec_sent];
          end
          rec_in.eol = (rec_sent % width) == width - 1;
          rec_in.eof = rec_sent == pixels - 1;
        end
        grant_gate = rng.chance(credit_percent);
        #1;

        // Expected head decision. The head decides behind its input skid
        // buffers on the registered grant, and its take leaves a cycle later.
        need         = (beats >= flow_from) && (beats < flow_from + pixels);
        admit_expect = (admitted < pixels) && dut.u_head.flow_q.valid && dut.u_head.rec_q.valid
            && (!need || dut.u_head.flow_credit_ok);
        pad_expect   = (admitted == pixels) && (beats < total) && (!need || dut.u_head.flow_credit_ok);
        if (dut.u_head.admit != admit_expect || dut.u_head.send_pad != pad_expect) begin
          $fatal(1, "head beat %0d: admit %b pad %b, expected %b and %b (flow %b, record %b, credit %b)", beats,
                 dut.u_head.admit, dut.u_head.send_pad, admit_expect, pad_expect, dut.u_head.flow_q.valid,
                 dut.u_head.rec_q.valid, dut.u_head.flow_credit_ok);
        end
        if (credit_take != take_before) begin
          $fatal(1, "head beat %0d: credit take %b at the port, expected %b", beats, credit_take, take_before);
        end
        if (admit_expect) begin
          if (admitted == 0) begin
            first_admit = cycles;
          end
          last_admit = cycles;
        end
        dry        += int'(credits < int'(CreditSpare) && need);
        admitted   += int'(admit_expect);
        beats      += int'(admit_expect || pad_expect);
        takes      += int'(take_before);
        take_before = (admit_expect || pad_expect) && need;
        flow_taken  = flow_in.valid && flow_in.ready;
        rec_taken  = rec_in.valid && rec_in.ready;
        settled     = (fill == 0) && (credits == int'(WrCredits)) && !take_before;
        if (flow_sent == pixels && rec_sent == pixels) begin
          idle++;
        end
      end
    end
    beat_in.valid       = 1'b0;
    flow_in.valid       = 1'b0;
    rec_in.valid        = 1'b0;
    grant_gate          = 1'b0;
    flow_out.credit_ret = 1'b0;
    if (flush_at < 0 && received != pixels) begin
      $fatal(1, "%0d flow words written, expected %0d", received, pixels);
    end
    if (later && flush_at < 0) begin
      if (beats != total || takes != pixels) begin
        $fatal(1, "head sent %0d beats and took %0d credits, expected %0d and %0d", beats, takes, total, pixels);
      end
      pixel_rate = real'(pixels) / real'(last_admit - first_admit + 1);
      $display("later pass, %0d stages: %0.3f pixels per clock, W0 peak %0d, out of credit %0d cycles", active,
               pixel_rate, fill_peak, dry);
      if (min_rate > 0 && pixel_rate * 100.0 < real'(min_rate)) begin
        $fatal(1, "%0.3f pixels per clock, below %0d percent", pixel_rate, min_rate);
      end
      if (expect_dry != 0 && dry == 0) begin
        $fatal(1, "credit never ran out, so the credit limit was not exercised");
      end
    end
  endtask

  initial begin
    int           u            [];
    int           v            [];
    int           u_exp        [];
    int           v_exp        [];
    int           u_step       [];
    int           v_step       [];
    logic  [63:0] rec          [];
    tb_rng        rng;
    int           first_active;
    int           last_active;

    if (!$value$plusargs("width=%d", width)) width = 17;
    if (!$value$plusargs("height=%d", height)) height = 16;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("credit=%d", credit_percent)) credit_percent = 100;
    if (!$value$plusargs("active=%d", active_only)) active_only = 0;
    if (!$value$plusargs("flush=%d", flush_first)) flush_first = 0;
    if (!$value$plusargs("pass=%s", pass_kind)) pass_kind = "first";
    if (!$value$plusargs("scene=%s", scene)) scene = "random_field";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "little_grebe";
    if (!$value$plusargs("drain=%d", drain_fast)) drain_fast = 100;
    if (!$value$plusargs("drain_low=%d", drain_low)) drain_low = 20;
    if (!$value$plusargs("slow_drain=%d", slow_drain)) slow_drain = 15;
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    if (!$value$plusargs("expect_dry=%d", expect_dry)) expect_dry = 0;
    if (width < 16 || width > int'(MAX_WIDTH) || height < 16) begin
      $fatal(1, "width %0d or height %0d outside the tested range", width, height);
    end
    if (pass_kind != "first" && pass_kind != "later") begin
      $fatal(1, "unknown pass kind %s", pass_kind);
    end
    if (active_only > int'(NUM_STAGES)) begin
      $fatal(1, "active stage count %0d above %0d", active_only, NUM_STAGES);
    end
    later               = (pass_kind == "later");
    first_active        = (active_only == 0) ? 1 : active_only;
    last_active         = (active_only == 0) ? int'(NUM_STAGES) : active_only;

    rng                 = new(seed_of(seed_name));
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
    grant_gate          = 1'b0;
    grant_pass          = 1'b0;
    rst_ni              = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int active = first_active; active <= last_active; active++) begin
      int iter_base;
      if (!make_scene(scene, width, height, rng, u, v, rec)) begin
        $fatal(1, "unknown scene %s", scene);
      end
      iter_base = int'(rng.range(0, MaxIters - active));
      u_exp     = u;
      v_exp     = v;
      for (int stage = 0; stage < active; stage++) begin
        jacobi(width, height, iter_base + stage + 1, u_exp, v_exp, rec, u_step, v_step);
        u_exp = u_step;
        v_exp = v_step;
      end
      if (scene == "flat_region" && (u_exp != u || v_exp != v)) begin
        $fatal(1, "reference moved a flat region");
      end
      if (scene == "smooth_ramp" && u_exp == u) begin
        $fatal(1, "reference left the smooth ramp unchanged");
      end

      // Cut pass, then the checked pass
      if (flush_first != 0) begin
        start_pass(later ? PassLater : PassFirst, active, iter_base);
        run_pass(rng, active, u_exp, v_exp, u, v, rec, int'(rng.range(width + 2, 3 * width + 40 * active)));
      end
      start_pass(later ? PassLater : PassFirst, active, iter_base);
      run_pass(rng, active, u_exp, v_exp, u, v, rec, -1);
      $display("%s pass, %0d of %0d stages, iterations %0d to %0d, scene %s width %0d: ok", pass_kind,
               active, NUM_STAGES, iter_base + 1, iter_base + active, scene, width);
    end

    // Closing start so the checker counts the last pass
    start_pass(PassNone, 0, 0);
    repeat (4) @(negedge clk_i);

    if (checked != longint'(last_active - first_active + 1) * width * height) begin
      $fatal(1, "checked %0d pixels, expected %0d", checked,
             (last_active - first_active + 1) * width * height);
    end
    $display("reference %s", cover_text());
    $display("TB PASS");
    $finish;
  end

endmodule
