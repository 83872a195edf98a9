// =============================================================================
// tb_sgof_warp.sv : warp unit testbench with fill responder
// =============================================================================

module tb_sgof_warp
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = DefaultMaxWidth
);

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sgof_pass_if pass ();
  sgof_stream_if coarse ();
  sgof_fill_if fill ();
  sgof_warp_if out ();

  sgof_warp #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .pass  (pass),
      .coarse(coarse),
      .fill  (fill),
      .out   (out)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string       test_name;
  string       seed_name;
  int unsigned width;
  int unsigned height;
  int unsigned level;
  int unsigned latency;
  int unsigned jitter;
  int unsigned band_rows;
  string       flow_file;
  int unsigned gap_pct;
  int unsigned stall_pct;
  bit          measure;
  real         max_cpp;  // worst-case cycles per pixel, checked when given

  // ===========================================================================
  // Random numbers from a named seed
  // ===========================================================================
  int unsigned rng_state;

  function automatic int unsigned hash_name(string name);
    int unsigned value;
    value = 32'h811c_9dc5;
    for (int i = 0; i < name.len(); i++) begin
      value = (value ^ int'(name[i])) * 32'h0100_0193;
    end
    return (value == 0) ? 32'h1 : value;
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  // ===========================================================================
  // Scene: I2, coarse flow and expected samples
  // ===========================================================================
  localparam logic [AddrW-1:0] I2Base = 32'h4000_1000;

  int unsigned  scene_width;
  int unsigned  scene_height;
  int unsigned  coarse_width;
  int unsigned  coarse_height;
  int unsigned  stride;
  bit           has_coarse;
  bit           wide;
  byte unsigned image         [];
  int unsigned  samples       [];
  int           coarse_u      [];
  int           coarse_v      [];
  int           expect_j      [];
  int           expect_u      [];
  int           expect_v      [];

  function automatic int sat16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int pixel(int x, int y);
    return int'(samples[y*scene_width+x]);
  endfunction

  // Initial flow by the upsampling rule and the warped sample by the bilinear
  // rule, both from the algorithm document.
  function automatic void build_reference();
    int x0, x1, y0, y1, wu, wv, px, py, ix, iy, fx, fy, xa, xb, ya, yb, sum;
    expect_j = new[scene_width * scene_height];
    expect_u = new[scene_width * scene_height];
    expect_v = new[scene_width * scene_height];
    for (int y = 0; y < int'(scene_height); y++) begin
      for (int x = 0; x < int'(scene_width); x++) begin
        wu = 0;
        wv = 0;
        if (has_coarse) begin
          x0 = x / 2;
          x1 = (x0 + x % 2 < int'(coarse_width) - 1) ? x0 + x % 2 : int'(coarse_width) - 1;
          y0 = y / 2;
          y1 = (y0 + y % 2 < int'(coarse_height) - 1) ? y0 + y % 2 : int'(coarse_height) - 1;
          sum = coarse_u[y0*coarse_width+x0] + coarse_u[y0*coarse_width+x1]
              + coarse_u[y1*coarse_width+x0] + coarse_u[y1*coarse_width+x1];
          wu = sat16((sum + 1) >>> 1);
          sum = coarse_v[y0*coarse_width+x0] + coarse_v[y0*coarse_width+x1]
              + coarse_v[y1*coarse_width+x0] + coarse_v[y1*coarse_width+x1];
          wv = sat16((sum + 1) >>> 1);
        end
        px = x * 128 + wu;
        py = y * 128 + wv;
        ix = px >>> 7;
        iy = py >>> 7;
        fx = px & 127;
        fy = py & 127;
        xa = clamp(ix, 0, scene_width - 1);
        xb = clamp(ix + 1, 0, scene_width - 1);
        ya = clamp(iy, 0, scene_height - 1);
        yb = clamp(iy + 1, 0, scene_height - 1);
        sum = (128 - fx) * (128 - fy) * pixel(xa, ya) + fx * (128 - fy) * pixel(xb, ya) +
            (128 - fx) * fy * pixel(xa, yb) + fx * fy * pixel(xb, yb);
        expect_j[y*scene_width+x] = (sum + 8192) >>> 14;
        expect_u[y*scene_width+x] = wu;
        expect_v[y*scene_width+x] = wv;
      end
    end
  endfunction

  // Coarse flow kinds
  typedef enum int {
    FlowNone,
    FlowTranslate,
    FlowRotate,
    FlowFar,
    FlowSaturate,
    FlowRandom,
    FlowRough,
    FlowFile
  } flow_kind_e;

  // Coarse flow words of a model scene, one hex word per line
  function automatic void read_flow_file();
    int fd;
    int count;
    logic [31:0] word;
    fd = $fopen(flow_file, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open flow file %s", flow_file);
    end
    for (int index = 0; index < int'(coarse_width * coarse_height); index++) begin
      count = $fscanf(fd, "%h", word);
      if (count != 1) begin
        $fatal(1, "flow file %s ends at word %0d", flow_file, index);
      end
      coarse_u[index] = int'($signed(word[15:0]));
      coarse_v[index] = int'($signed(word[31:16]));
    end
    $fclose(fd);
  endfunction

  function automatic void build_scene(int unsigned scene_w, int unsigned scene_h, flow_kind_e kind);
    real angle, cx, cy, fine_x, fine_y;
    int index;
    scene_width   = scene_w;
    scene_height  = scene_h;
    coarse_width  = (scene_w + 1) / 2;
    coarse_height = (scene_h + 1) / 2;
    wide          = (level != 0);
    stride        = (((scene_w << wide) + 15) / 16) * 16 + 32;
    has_coarse    = (kind != FlowNone) && !(kind == FlowFile && flow_file == "");
    image         = new[stride * scene_h];
    samples       = new[scene_w * scene_h];
    for (int i = 0; i < int'(stride * scene_h); i++) begin
      image[i] = byte'(rand32());
    end
    // Level 0 is read as 256 * byte, levels 1 and up hold Q8.8 samples
    for (int y = 0; y < int'(scene_h); y++) begin
      for (int x = 0; x < int'(scene_w); x++) begin
        if (wide) begin
          samples[y*scene_w+x] = int'(image[y*stride+2*x]) + 256 * int'(image[y*stride+2*x+1]);
        end else begin
          samples[y*scene_w+x] = 256 * int'(image[y*stride+x]);
        end
      end
    end
    coarse_u = new[coarse_width * coarse_height];
    coarse_v = new[coarse_width * coarse_height];
    angle    = 4.0 * 3.14159265358979 / 180.0;
    cx       = (real'(scene_w) - 1.0) / 2.0;
    cy       = (real'(scene_h) - 1.0) / 2.0;
    for (int y = 0; y < int'(coarse_height); y++) begin
      for (int x = 0; x < int'(coarse_width); x++) begin
        index = y * coarse_width + x;
        case (kind)
          FlowTranslate: begin
            coarse_u[index] = 83;
            coarse_v[index] = -45;
          end
          FlowRotate: begin
            // Fine flow of a rotation about the centre, halved onto the coarse grid
            fine_x = 2.0 * x - cx;
            fine_y = 2.0 * y - cy;
            coarse_u[index] = int'(((($cos(angle) - 1.0) * fine_x - $sin(angle) * fine_y) * 128.0) / 2.0);
            coarse_v[index] = int'((($sin(angle) * fine_x + ($cos(angle) - 1.0) * fine_y) * 128.0) / 2.0);
          end
          FlowFar: begin
            coarse_u[index] = (y % 2 == 0) ? 300 * 64 : -300 * 64;
            coarse_v[index] = (x % 2 == 0) ? -200 * 64 : 200 * 64;
          end
          FlowSaturate: begin
            coarse_u[index] = (rand32() % 2 == 0) ? 32767 : -32768;
            coarse_v[index] = (rand32() % 3 == 0) ? -32768 : 32767;
          end
          FlowRandom: begin
            coarse_u[index] = int'(rand32() % 769) - 384;
            coarse_v[index] = int'(rand32() % 769) - 384;
          end
          // Sample rows and columns spread over a band of band_rows
          FlowRough: begin
            coarse_u[index] = int'(rand32() % (64 * band_rows)) - 32 * int'(band_rows);
            coarse_v[index] = int'(rand32() % (64 * band_rows)) - 32 * int'(band_rows);
          end
          default: begin
            coarse_u[index] = 0;
            coarse_v[index] = 0;
          end
        endcase
      end
    end
    if (kind == FlowFile && has_coarse) begin
      read_flow_file();
    end
    build_reference();
  endfunction

  // ===========================================================================
  // Cycle count and watchdog
  // ===========================================================================
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  longint unsigned progress_cycle;
  longint unsigned progress_limit;  // cycles allowed between two samples

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking && cycle > progress_cycle + progress_limit) begin
      $fatal(1, "watchdog: no sample for %0d cycles at cycle %0d (%0d of %0d samples)", progress_limit,
             cycle, out_index, scene_width * scene_height);
    end
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: no progress by cycle %0d (%0d of %0d samples)", cycle, out_index,
             scene_width * scene_height);
    end
  end

  // ===========================================================================
  // Statistics from the design hierarchy
  // ===========================================================================
  // Cycles in which the tag stage holds a pixel without pushing it, and the
  // side fills, which serve lines whose set a queued request still reads.
  // The round trip of a fill runs from its issue in the tag stage to the
  // cycle its last beat leaves the response buffer, the time it holds one of
  // the MaxFillOut tracking entries. The port latency runs from the request
  // handshake to the first beat handshake. The shortest round trip of a
  // four-beat fill less the shortest port latency is the unit's own share.
  typedef struct {
    longint unsigned cycle;
    int unsigned     beats;
  } fill_issue_t;

  logic            tag_stall;
  longint unsigned stall_cycles;
  longint unsigned side_fills;
  longint unsigned fill_beats;
  fill_issue_t     fill_issues      [$];
  longint unsigned fill_port_cycles [$];
  longint unsigned fill_trip_max;
  longint unsigned fill_trip_min;
  longint unsigned port_latency_min;
  bit              port_first_beat;
  bit              stats_run;

  assign tag_stall = dut.u_tag.held_valid && !dut.u_tag.req_push_o;

  always @(posedge clk) begin
    longint unsigned trip;
    if (!rst_n || dut.clear || fill_drop) begin
      fill_issues.delete();
      fill_port_cycles.delete();
      port_first_beat = 1'b1;
    end else begin
      if (dut.u_fill.track_pop) begin
        if (fill_issues.size() == 0) begin
          $fatal(1, "fill completed at cycle %0d with none issued", cycle);
        end
        trip = cycle - fill_issues[0].cycle;
        if (stats_run && trip > fill_trip_max) fill_trip_max = trip;
        if (stats_run && fill_issues[0].beats == 4 && trip < fill_trip_min) fill_trip_min = trip;
        void'(fill_issues.pop_front());
      end
      if (dut.u_tag.fill_push_o) begin
        fill_issues.push_back('{cycle, int'(dut.u_tag.fill_entry_o.beats)});
      end
      if (fill.rsp_valid && fill.rsp_ready) begin
        if (port_first_beat) begin
          if (fill_port_cycles.size() == 0) begin
            $fatal(1, "fill beat at cycle %0d with no request taken", cycle);
          end
          if (stats_run && cycle - fill_port_cycles[0] < port_latency_min) begin
            port_latency_min = cycle - fill_port_cycles[0];
          end
          void'(fill_port_cycles.pop_front());
        end
        port_first_beat = fill.rsp_last;
      end
      if (fill.req_valid && fill.req_ready) begin
        fill_port_cycles.push_back(cycle);
      end
    end
    if (stats_run) begin
      stall_cycles <= stall_cycles + longint'(tag_stall);
      side_fills   <= side_fills + longint'(dut.u_tag.fill_push_o && dut.u_tag.fill_entry_o.side);
      fill_beats   <= fill_beats + longint'(fill.rsp_valid && fill.rsp_ready);
    end
  end

  // ===========================================================================
  // Fill port responder
  // ===========================================================================
  typedef struct {
    logic [AddrW-1:0] addr;
    int unsigned      beats;
    longint unsigned  due;
  } fill_req_t;

  fill_req_t   fill_queue [$];
  int unsigned rsp_beat;
  bit          fill_drop;
  int unsigned fill_count;

  function automatic logic [AxiDataW-1:0] memory_beat(logic [AddrW-1:0] addr);
    logic [AxiDataW-1:0] data;
    int unsigned offset;
    offset = addr - I2Base;
    for (int i = 0; i < 16; i++) begin
      data[i*8+:8] = (offset + i < image.size()) ? image[offset+i] : 8'hxx;
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || fill_drop) begin
      fill_queue.delete();
      rsp_beat = 0;
      fill.req_ready <= 1'b0;
      fill.rsp_valid <= 1'b0;
      fill.rsp_last  <= 1'b0;
    end else begin
      if (fill.req_valid && fill.req_ready) begin
        if (fill.req_addr < I2Base || fill.req_addr + 16 * fill.req_beats > I2Base + image.size()) begin
          $fatal(1, "fill request 0x%08x x %0d outside I2", fill.req_addr, fill.req_beats);
        end
        fill_queue.push_back('{fill.req_addr, int'(fill.req_beats),
                             cycle + longint'(latency) + longint'((jitter != 0) ? rand32() % jitter : 0)});
        fill_count++;
      end
      fill.req_ready <= !chance(gap_pct);

      if (fill.rsp_valid && fill.rsp_ready) begin
        if (fill.rsp_last) begin
          void'(fill_queue.pop_front());
          rsp_beat = 0;
        end else begin
          rsp_beat++;
        end
      end
      if (!(fill.rsp_valid && !fill.rsp_ready)) begin
        if (fill_queue.size() > 0 && fill_queue[0].due <= cycle && !chance(gap_pct)) begin
          fill.rsp_valid <= 1'b1;
          fill.rsp_data  <= memory_beat(fill_queue[0].addr + 16 * rsp_beat);
          fill.rsp_last  <= (rsp_beat + 1 == fill_queue[0].beats);
        end else begin
          fill.rsp_valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Coarse flow source
  // ===========================================================================
  bit          coarse_run;
  int unsigned coarse_index;

  always @(posedge clk) begin
    if (!rst_n || !coarse_run) begin
      coarse_index = 0;
      coarse.valid <= 1'b0;
      coarse.eol   <= 1'b0;
      coarse.eof   <= 1'b0;
    end else begin
      if (coarse.valid && coarse.ready) begin
        coarse_index++;
      end
      if (!(coarse.valid && !coarse.ready)) begin
        if (coarse_index < coarse_width * coarse_height && !chance(gap_pct)) begin
          coarse.valid <= 1'b1;
          coarse.data  <= {32'h0, 16'(coarse_v[coarse_index]), 16'(coarse_u[coarse_index])};
          coarse.eol   <= (coarse_index % coarse_width == coarse_width - 1);
          coarse.eof   <= (coarse_index == coarse_width * coarse_height - 1);
        end else begin
          coarse.valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Sample checker
  // ===========================================================================
  bit              checking;
  bit              discarding;
  int unsigned     out_index;
  longint unsigned last_out_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      out.ready <= 1'b0;
    end else begin
      if (out.valid && out.ready && !discarding) begin
        if (!checking) begin
          $fatal(1, "unexpected sample at cycle %0d", cycle);
        end
        if (out_index >= scene_width * scene_height) begin
          $fatal(1, "more than %0d samples", scene_width * scene_height);
        end
        if (int'(out.sample.i2w) != expect_j[out_index]
            || int'(out.sample.w.u) != expect_u[out_index]
            || int'(out.sample.w.v) != expect_v[out_index]) begin
          $fatal(1, "pixel (%0d, %0d): got J %0d w (%0d, %0d), expected J %0d w (%0d, %0d)",
                 out_index % scene_width, out_index / scene_width, out.sample.i2w, $signed(out.sample.w.u),
                 $signed(out.sample.w.v), expect_j[out_index], expect_u[out_index], expect_v[out_index]);
        end
        out_index++;
        last_out_cycle = cycle;
        progress_cycle = cycle;
      end
      out.ready <= !chance(stall_pct);
    end
  end

  // ===========================================================================
  // Pass control
  // ===========================================================================
  task automatic start_pass(pass_kind_e kind);
    @(posedge clk);
    pass.cfg.kind          <= kind;
    pass.cfg.level         <= LevelW'(level);
    pass.cfg.width         <= DimW'(scene_width);
    pass.cfg.height        <= DimW'(scene_height);
    pass.cfg.has_coarse    <= has_coarse;
    pass.cfg.coarse_width  <= DimW'(coarse_width);
    pass.cfg.coarse_height <= DimW'(coarse_height);
    pass.cfg.pyr_builds    <= '0;
    pass.cfg.active_stages <= 4'd1;
    pass.cfg.write_records <= 1'b0;
    pass.cfg.iter_base     <= '0;
    pass.cfg.alpha2        <= 24'd1;
    pass.cfg.i2_base       <= I2Base;
    pass.cfg.i2_stride     <= AddrW'(stride);
    pass.start             <= 1'b1;
    out_index = 0;
    checking  = (kind == PassFirst);
    @(posedge clk);
    pass.start <= 1'b0;
    coarse_run = has_coarse && (kind == PassFirst);
  endtask

  task automatic run_pass(string label);
    longint unsigned start_cycle;
    // The unit takes at most 17 cycles per pixel at full fill bandwidth.
    watchdog_limit = cycle + 24 * scene_width * scene_height + 20 * (latency + jitter) * scene_height + 20000;
    progress_cycle = cycle;
    stall_cycles = 0;
    side_fills = 0;
    fill_beats = 0;
    fill_trip_max = 0;
    fill_trip_min = 64'hffff_ffff;
    port_latency_min = 64'hffff_ffff;
    stats_run = 1'b1;
    start_pass(PassFirst);
    start_cycle = cycle;
    wait (out_index == scene_width * scene_height);
    repeat (20) @(posedge clk);
    if (out_index != scene_width * scene_height) begin
      $fatal(1, "%s: %0d samples, expected %0d", label, out_index, scene_width * scene_height);
    end
    $display("%s: %0dx%0d checked, %0d fills, %0d cycles", label, scene_width, scene_height, fill_count,
             last_out_cycle - start_cycle);
    stats_run = 1'b0;
    $display(
        "warp stats: level %0d, %0d cycles, %0d fills, %0d side fills, %0d fill beats, %0d tag stall cycles, fill round trip up to %0d",
        level, last_out_cycle - start_cycle, fill_count, side_fills, fill_beats, stall_cycles, fill_trip_max);
    if (fill_trip_min != 64'hffff_ffff) begin
      $display(
          "warp fills: shortest round trip of a 4-beat fill %0d, shortest port latency %0d, unit share %0d",
          fill_trip_min, port_latency_min, fill_trip_min - port_latency_min - 3);
    end
    if (measure) begin
      $display("figure: warp_cycles_per_pixel %0.4f (%0dx%0d, fill latency %0d)",
               real'(last_out_cycle - start_cycle) / real'(scene_width * scene_height), scene_width,
               scene_height, latency);
    end
    if (max_cpp > 0.0 && real'(last_out_cycle - start_cycle) > max_cpp * real'(scene_width * scene_height)) begin
      $fatal(1, "%s: %0.4f cycles per pixel, worst case %0.2f", label,
             real'(last_out_cycle - start_cycle) / real'(scene_width * scene_height), max_cpp);
    end
    coarse_run = 1'b0;
    fill_count = 0;
  endtask

  // A later pass must leave the unit still: no coarse read, fill or sample
  task automatic idle_pass();
    watchdog_limit = cycle + 1000;
    start_pass(PassLater);
    repeat (50) begin
      @(posedge clk);
      if (coarse.ready || fill.req_valid || out.valid) begin
        $fatal(1, "warp active in a later pass");
      end
    end
  endtask

  // Flush part way through a pass, then run a full pass on a new scene
  task automatic flush_pass();
    watchdog_limit = cycle + 24 * scene_width * scene_height + 20 * (latency + jitter) * scene_height + 20000;
    progress_cycle = cycle;
    start_pass(PassFirst);
    wait (out_index >= scene_width * scene_height / 3);
    discarding = 1'b1;
    coarse_run = 1'b0;
    fill_drop  = 1'b1;
    repeat (3) @(posedge clk);
    pass.flush <= 1'b1;
    @(posedge clk);
    pass.flush <= 1'b0;
    fill_drop = 1'b0;
    // The unit registers the flush, so its output buffer holds a sample for
    // one more cycle.
    repeat (2) @(posedge clk);
    discarding = 1'b0;
    checking   = 1'b0;
    repeat (10) @(posedge clk);
    if (out.valid || fill.req_valid) begin
      $fatal(1, "warp not idle after flush");
    end
    $display("flush after %0d samples", out_index);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rotate";
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "warp_texture";
    if (!$value$plusargs("width=%d", width)) width = 64;
    if (!$value$plusargs("height=%d", height)) height = 32;
    if (!$value$plusargs("level=%d", level)) level = 0;
    if (!$value$plusargs("flow_file=%s", flow_file)) flow_file = "";
    if (!$value$plusargs("latency=%d", latency)) latency = 20;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 0;
    if (!$value$plusargs("band=%d", band_rows)) band_rows = 16;
    if (!$value$plusargs("gaps=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    measure        = $test$plusargs("measure");
    progress_limit = 40 * longint'(latency + jitter) + 5000;
    progress_cycle = 0;
    if (!$value$plusargs("max_cpp=%f", max_cpp)) max_cpp = 0.0;
    rng_state      = hash_name(seed_name);

    watchdog_limit = 1000;
    cycle          = 0;
    rst_n          = 1'b0;
    pass.start     = 1'b0;
    pass.flush     = 1'b0;
    pass.cfg       = '0;
    fill_drop      = 1'b0;
    stats_run      = 1'b0;
    coarse_run     = 1'b0;
    checking       = 1'b0;
    discarding     = 1'b0;
    out_index      = 0;
    fill_count     = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    build_scene(width, height, FlowRotate);
    idle_pass();

    case (test_name)
      "zero": begin
        build_scene(width, height, FlowNone);
        run_pass("zero flow");
      end
      "translate": begin
        build_scene(width, height, FlowTranslate);
        run_pass("translation");
      end
      "rotate": begin
        build_scene(width, height, FlowRotate);
        run_pass("rotation 4 deg");
      end
      "far": begin
        build_scene(width, height, FlowFar);
        run_pass("flow far outside");
      end
      "saturate": begin
        build_scene(width, height, FlowSaturate);
        run_pass("saturated flow");
      end
      "file": begin
        build_scene(width, height, FlowFile);
        run_pass("model flow");
      end
      "rough": begin
        build_scene(width, height, FlowRough);
        run_pass("rough flow");
      end
      "coarse": begin
        build_scene(width, height, FlowRandom);
        run_pass("coarse upsampling");
      end
      "flush": begin
        build_scene(width, height, FlowRotate);
        flush_pass();
        build_scene(width - 3, height + 5, FlowRandom);
        run_pass("pass after flush");
        build_scene(width, height, FlowTranslate);
        run_pass("second pass");
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    idle_pass();
    $display("TB PASS");
    $finish;
  end

endmodule
