// =============================================================================
// sgof_sgm_tb.sv : stereo engine top-level testbench
// =============================================================================

module sgof_sgm_tb;
  import sgof_pkg::AxiIdW;
  import sgof_pkg::AddrW;
  import sgof_pkg::AxiDataW;
  import sgof_pkg::AxiStrbW;
  import sgof_pkg::BeatBytes;
  import sgof_sgm_pkg::*;

  parameter int unsigned MAX_WIDTH = SgmDefaultMaxWidth;
  parameter int unsigned MAX_DISP  = SgmDefaultMaxDisp;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [11:0] RegId          = 12'(SgmRegId);
  localparam logic [11:0] RegConfig      = 12'(SgmRegConfig);
  localparam logic [11:0] RegCtrl        = 12'(SgmRegCtrl);
  localparam logic [11:0] RegStatus      = 12'(SgmRegStatus);
  localparam logic [11:0] RegSticky      = 12'(SgmRegSticky);
  localparam logic [11:0] RegIrqStatus   = 12'(SgmRegIrqStatus);
  localparam logic [11:0] RegIrqEnable   = 12'(SgmRegIrqEnable);
  localparam logic [11:0] RegCplInfo     = 12'(SgmRegCplInfo);
  localparam logic [11:0] RegCplAddr     = 12'(SgmRegCplAddr);
  localparam logic [11:0] RegCplCycles   = 12'(SgmRegCplCycles);
  localparam logic [11:0] RegCplPop      = 12'(SgmRegCplPop);
  localparam logic [11:0] RegLeftBase    = 12'(SgmRegLeftBase);
  localparam logic [11:0] RegLeftStride  = 12'(SgmRegLeftStride);
  localparam logic [11:0] RegRightBase   = 12'(SgmRegRightBase);
  localparam logic [11:0] RegRightStride = 12'(SgmRegRightStride);
  localparam logic [11:0] RegOutBase     = 12'(SgmRegOutBase);
  localparam logic [11:0] RegOutStride   = 12'(SgmRegOutStride);
  localparam logic [11:0] RegSize        = 12'(SgmRegSize);
  localparam logic [11:0] RegMatch       = 12'(SgmRegMatch);
  localparam logic [11:0] RegTag         = 12'(SgmRegTag);

  localparam logic [31:0] MatchMask = 32'h137f_7fff;
  localparam logic [31:0] TagMask   = 32'h0000_ffff;

  localparam logic [31:0] CtrlPush  = 32'h1 << SgmCtrlPush;
  localparam logic [31:0] CtrlAbort = 32'h1 << SgmCtrlAbort;

  localparam int ResDone     = 0;
  localparam int ResInvalid  = 1;
  localparam int ResBusError = 2;
  localparam int ResAborted  = 4;

  localparam int ExpectOkay  = 0;
  localparam int ExpectError = 1;

  localparam int          DirRead    = 1;
  localparam int          DirWrite   = 2;
  localparam logic [7:0]  PoisonByte = 8'hc3;
  localparam logic [1:0]  RespSlverr = 2'b10;
  localparam logic [1:0]  RespDecerr = 2'b11;
  localparam int unsigned MaxJobs    = SgmQueueDepth + 1;
  localparam int unsigned ShownDiffs = 10;

  typedef struct {
    string           name;
    int unsigned     width;
    int unsigned     height;
    int unsigned     ndisp;
    int unsigned     p1;
    int unsigned     p2;
    int unsigned     lr_en;
    int unsigned     lr_max;
    longint unsigned left_base;
    longint unsigned left_stride;
    longint unsigned right_base;
    longint unsigned right_stride;
    longint unsigned out_base;
    longint unsigned out_stride;
    int unsigned     tag;
    longint unsigned first_word;
  } job_t;

  // ===========================================================================
  // Clock, reset and the engine
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [11:0]         paddr;
  logic [31:0]         pwdata;
  logic [3:0]          pstrb;
  logic [2:0]          pprot;
  logic [31:0]         prdata;
  logic                pready;
  logic                pslverr;

  logic [AxiIdW-1:0]   awid;
  logic [AddrW-1:0]    awaddr;
  logic [7:0]          awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;
  logic                awlock;
  logic [3:0]          awcache;
  logic [2:0]          awprot;
  logic [3:0]          awqos;
  logic                awvalid;
  logic                awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [AxiIdW-1:0]   bid;
  logic [1:0]          bresp;
  logic                bvalid;
  logic                bready;
  logic [AxiIdW-1:0]   arid;
  logic [AddrW-1:0]    araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arlock;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic [3:0]          arqos;
  logic                arvalid;
  logic                arready;
  logic [AxiIdW-1:0]   rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
  logic                irq;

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

  sgof_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awlock_i (awlock),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awqos_i  (awqos),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arlock_i (arlock),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arqos_i  (arqos),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  sgof_sgm_top #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arqos_o  (arqos),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .irq_o          (irq)
  );

  // ===========================================================================
  // Watchdog and cycle marks
  // ===========================================================================

  // The whole-run limit is sized from the case unless +max_cycles is given.
  // A job that is open with no bus handshake for stall_cycles ends the run
  // much earlier.
  longint unsigned max_cycles        = 200_000;
  longint unsigned stall_cycles      = 50_000;
  bit              jobs_open         = 1'b0;
  longint unsigned open_cycle        = 0;
  bit              poll_mode         = 1'b0;
  longint unsigned ctrl_access_cycle = 0;
  longint unsigned irq_rise_cycle    = 0;
  bit              irq_rise_armed    = 1'b0;

  task automatic watchdog_report();
    $display("watchdog: %0d read and %0d write bursts, %0d read and %0d write beats, last handshake %0d",
             u_mem.rd_bursts, u_mem.wr_bursts, u_mem.rd_beats, u_mem.wr_beats, u_mem.last_activity_cycle);
    $display("watchdog: %0d reads, %0d writes, %0d W beats outstanding, ARVALID %0b AWVALID %0b WVALID %0b",
             u_mem.outstanding_reads(), u_mem.outstanding_writes(), u_mem.pending_wbeats(), arvalid, awvalid,
             wvalid);
  endtask

  always @(posedge clk) begin
    if (u_mem.cycle >= max_cycles) begin
      watchdog_report();
      $fatal(1, "watchdog: no verdict after %0d cycles", max_cycles);
    end
    if (jobs_open && rst_n && u_mem.cycle > open_cycle + stall_cycles &&
        u_mem.cycle > u_mem.last_activity_cycle + stall_cycles) begin
      watchdog_report();
      $fatal(1, "watchdog: a job is open and the bus has been still for %0d cycles (cycle %0d)", stall_cycles,
             u_mem.cycle);
    end
  end

  // Cycles are numbered as the memory model counts them, at the edge that
  // ends the cycle. A write acts in its access cycle with PREADY high.
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && pwrite && paddr == RegCtrl) ctrl_access_cycle = u_mem.cycle;
    if (rst_n && $isunknown(irq)) $fatal(1, "irq: irq_o is unknown");
    if (rst_n && poll_mode && irq === 1'b1) $fatal(1, "irq: irq_o is high with IRQ_ENABLE zero");
    if (irq_rise_armed && irq === 1'b1) begin
      irq_rise_cycle = u_mem.cycle;
      irq_rise_armed = 1'b0;
    end
  end

  // ===========================================================================
  // Case state
  // ===========================================================================

  string           case_dir;
  job_t            jobs[$];
  logic [15:0]     expected[];
  longint unsigned push_cycle;
  logic [31:0]     cpl_info;
  logic [31:0]     cpl_addr;
  logic [31:0]     cpl_cycles;

  longint unsigned mark_rd_left;
  longint unsigned mark_rd_right;
  longint unsigned mark_wr_beats;
  longint unsigned mark_wr_bytes;
  longint unsigned mark_handshakes;
  int unsigned     figures_missed = 0;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  function automatic longint unsigned row_beats(longint unsigned bytes);
    return (bytes + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic longint unsigned job_steps(job_t job);
    longint unsigned upper;
    longint unsigned lower;
    upper = longint'((job.height + 1) / 2) * job.width;
    lower = longint'(job.height / 2) * job.width + Skew;
    return upper > lower ? upper : lower;
  endfunction

  // Clocks of steps alone, which no job can beat
  function automatic longint unsigned step_cycles(job_t job);
    return 2 * longint'(job.ndisp / Lanes) * job_steps(job);
  endfunction

  function automatic longint unsigned job_pixels(job_t job);
    return longint'(job.width) * job.height;
  endfunction

  function automatic logic [31:0] match_word(job_t job);
    return 32'(job.ndisp) << MatchNdispLsb | 32'(job.p1) << MatchP1Lsb | 32'(job.p2) << MatchP2Lsb |
           32'(job.lr_max) << MatchLrMaxLsb | 32'(job.lr_en) << MatchLrEnBit;
  endfunction

  function automatic bit in_buffer(longint unsigned addr, longint unsigned base, longint unsigned stride,
                                   int unsigned rows);
    return addr >= base && addr < base + stride * rows;
  endfunction

  // ===========================================================================
  // Case files
  // ===========================================================================

  function automatic int hex_nibble(byte c);
    if (c >= "0" && c <= "9") return int'(c) - 48;
    if (c >= "a" && c <= "f") return int'(c) - 87;
    if (c >= "A" && c <= "F") return int'(c) - 55;
    return -1;
  endfunction

  function automatic string strip(string s);
    int first;
    int last;
    first = 0;
    last  = s.len() - 1;
    while (first <= last && (s[first] == " " || s[first] == "\t")) first++;
    while (last >= first && (s[last] == "\n" || s[last] == "\r" || s[last] == " " || s[last] == "\t")) last--;
    return last < first ? "" : s.substr(first, last);
  endfunction

  function automatic longint unsigned parse_number(string s, string what);
    longint unsigned value;
    int              digit;
    value = 0;
    if (s.len() > 2 && s[0] == "0" && (s[1] == "x" || s[1] == "X")) begin
      for (int i = 2; i < s.len(); i++) begin
        if (s[i] == "_") continue;
        digit = hex_nibble(s[i]);
        if (digit < 0) $fatal(1, "case: bad hex number '%s' in %s", s, what);
        value = value * 16 + longint'(digit);
      end
      return value;
    end
    if (s.len() == 0) $fatal(1, "case: empty number in %s", what);
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] < "0" || s[i] > "9") $fatal(1, "case: bad decimal number '%s' in %s", s, what);
      value = value * 10 + longint'(s[i] - "0");
    end
    return value;
  endfunction

  function automatic job_t load_desc(string name);
    int              fd;
    string           path;
    string           line;
    string           key;
    string           text;
    longint unsigned values[string];
    string           keys[$];
    job_t            job;
    path = {case_dir, "/", name, "/desc.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "case: cannot open %s", path);
    while ($fgets(line, fd) != 0) begin
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %s", key, text) != 2) $fatal(1, "case: unparsed line '%s' in %s", line, path);
      if (values.exists(key)) $fatal(1, "case: key %s given twice in %s", key, path);
      values[key] = parse_number(text, path);
    end
    $fclose(fd);
    keys = '{"width", "height", "ndisp", "p1", "p2", "lr_en", "lr_max", "left_base", "left_stride",
             "right_base", "right_stride", "out_base", "out_stride", "tag"};
    foreach (keys[i]) if (!values.exists(keys[i])) $fatal(1, "case: %s has no %s", path, keys[i]);
    foreach (values[k]) begin
      bit known;
      known = 1'b0;
      foreach (keys[i]) if (keys[i] == k) known = 1'b1;
      if (!known) $fatal(1, "case: unknown key %s in %s", k, path);
    end
    job.name         = name;
    job.width        = int'(values["width"]);
    job.height       = int'(values["height"]);
    job.ndisp        = int'(values["ndisp"]);
    job.p1           = int'(values["p1"]);
    job.p2           = int'(values["p2"]);
    job.lr_en        = int'(values["lr_en"]);
    job.lr_max       = int'(values["lr_max"]);
    job.left_base    = values["left_base"];
    job.left_stride  = values["left_stride"];
    job.right_base   = values["right_base"];
    job.right_stride = values["right_stride"];
    job.out_base     = values["out_base"];
    job.out_stride   = values["out_stride"];
    job.tag          = int'(values["tag"]);
    job.first_word   = 0;
    return job;
  endfunction

  // The testbench runs only jobs that the build accepts, so a case made for
  // another build stops here instead of ending INVALID
  function automatic void check_desc(job_t job);
    string why;
    why = "";
    if (job.ndisp % 16 != 0 || job.ndisp < MinDisp || job.ndisp > MAX_DISP) why = "NDISP";
    else if (job.width < job.ndisp || job.width > MAX_WIDTH) why = "width";
    else if (job.height < MinHeight || job.height > 4095) why = "height";
    else if (job.p1 < 1 || job.p2 < job.p1 || job.p2 > 127) why = "penalties";
    else if (job.lr_en > 1 || job.lr_max > 3 || job.tag > 16'hffff) why = "LR or tag field";
    else if ((job.left_base | job.left_stride | job.right_base | job.right_stride | job.out_base |
              job.out_stride) % 16 != 0) why = "alignment";
    else if (job.left_stride < job.width || job.right_stride < job.width || job.out_stride < 2 * job.width)
      why = "stride";
    else if (job.left_base + job.left_stride * job.height > 64'h1_0000_0000 ||
             job.right_base + job.right_stride * job.height > 64'h1_0000_0000 ||
             job.out_base + job.out_stride * job.height > 64'h1_0000_0000) why = "buffer end";
    if (why != "") begin
      $fatal(1, "case: job %s breaks the %s rule for MAX_WIDTH %0d MAX_DISP %0d", job.name, why, MAX_WIDTH,
             MAX_DISP);
    end
  endfunction

  // Hex values, one a line of a fixed digit count
  task automatic load_values(string path, int digits, longint unsigned count,
                             output longint unsigned values[]);
    int              fd;
    string           line;
    longint unsigned seen;
    longint unsigned value;
    int              nibble;
    values = new[count];
    fd     = $fopen(path, "r");
    if (fd == 0) $fatal(1, "case: cannot open %s", path);
    seen = 0;
    while ($fgets(line, fd) != 0) begin
      line = strip(line);
      if (line.len() == 0) continue;
      if (line.len() != digits) $fatal(1, "case: line %0d '%s' of %s is not %0d hex digits", seen + 1, line,
                                       path, digits);
      value = 0;
      for (int i = 0; i < digits; i++) begin
        nibble = hex_nibble(line[i]);
        if (nibble < 0) $fatal(1, "case: line %0d '%s' of %s is not hex", seen + 1, line, path);
        value = value * 16 + longint'(nibble);
      end
      if (seen >= count) $fatal(1, "case: %s holds more than %0d values", path, count);
      values[seen] = value;
      seen++;
    end
    $fclose(fd);
    if (seen != count) $fatal(1, "case: %s holds %0d values, the frame needs %0d", path, seen, count);
  endtask

  task automatic load_frame(string path, longint unsigned base, longint unsigned stride, job_t job);
    longint unsigned values[];
    load_values(path, 2, job_pixels(job), values);
    for (longint unsigned y = 0; y < job.height; y++) begin
      for (longint unsigned x = 0; x < job.width; x++) begin
        u_mem.put_byte(33'(base + y * stride + x), 8'(values[y*job.width+x]));
      end
    end
  endtask

  task automatic load_case();
    int              fd;
    string           line;
    string           names[$];
    longint unsigned total;
    longint unsigned values[];
    job_t            job;
    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "case: +case_dir is needed by this test");
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "case: cannot open %s/jobs.txt", case_dir);
    while ($fgets(line, fd) != 0) begin
      line = strip(line);
      if (line.len() != 0 && line[0] != "#") names.push_back(line);
    end
    $fclose(fd);
    if (names.size() == 0) $fatal(1, "case: %s/jobs.txt names no job", case_dir);

    total = 0;
    foreach (names[i]) begin
      job            = load_desc(names[i]);
      job.first_word = total;
      check_desc(job);
      jobs.push_back(job);
      total += job_pixels(job);
    end
    check_apart();

    expected = new[total];
    foreach (jobs[i]) begin
      load_frame({case_dir, "/", jobs[i].name, "/left.hex"}, jobs[i].left_base, jobs[i].left_stride, jobs[i]);
      load_frame({case_dir, "/", jobs[i].name, "/right.hex"}, jobs[i].right_base, jobs[i].right_stride,
                 jobs[i]);
      load_values({case_dir, "/", jobs[i].name, "/expected.hex"}, 4, job_pixels(jobs[i]), values);
      foreach (values[k]) expected[jobs[i].first_word+k] = 16'(values[k]);
      $display("case: job %s %0dx%0d NDISP %0d P1 %0d P2 %0d LR_EN %0d LR_MAX %0d tag 0x%04h", jobs[i].name,
               jobs[i].width, jobs[i].height, jobs[i].ndisp, jobs[i].p1, jobs[i].p2, jobs[i].lr_en,
               jobs[i].lr_max, jobs[i].tag);
    end
    size_watchdog();
  endtask

  // Buffers of a case must not overlap, because the memory checks place
  // every byte in exactly one of them
  function automatic void check_apart();
    longint unsigned starts[$];
    longint unsigned ends[$];
    foreach (jobs[i]) begin
      starts.push_back(jobs[i].left_base);
      ends.push_back(jobs[i].left_base + jobs[i].left_stride * jobs[i].height);
      starts.push_back(jobs[i].right_base);
      ends.push_back(jobs[i].right_base + jobs[i].right_stride * jobs[i].height);
      starts.push_back(jobs[i].out_base);
      ends.push_back(jobs[i].out_base + jobs[i].out_stride * jobs[i].height);
    end
    foreach (starts[i]) begin
      foreach (starts[k]) begin
        if (k <= i) continue;
        if (starts[i] < ends[k] && starts[k] < ends[i]) $fatal(1, "case: two buffers of the case overlap");
      end
    end
  endfunction

  // Twice the step clocks, the first rows and a margin for each job, scaled
  // by the slowest random ready
  task automatic size_watchdog();
    longint unsigned budget;
    longint unsigned value;
    int unsigned     slowest;
    if ($value$plusargs("max_cycles=%d", value)) begin
      max_cycles = value;
      return;
    end
    budget = 0;
    foreach (jobs[i]) begin
      budget += 2 * step_cycles(jobs[i]) + longint'(jobs[i].height + 8) *
                (longint'(u_mem.rd_latency) + longint'(u_mem.wr_latency) + 64) + 20_000;
    end
    slowest = u_mem.arready_pct;
    if (u_mem.rvalid_pct < slowest) slowest = u_mem.rvalid_pct;
    if (u_mem.awready_pct < slowest) slowest = u_mem.awready_pct;
    if (u_mem.wready_pct < slowest) slowest = u_mem.wready_pct;
    if (u_mem.bvalid_pct < slowest) slowest = u_mem.bvalid_pct;
    if (slowest < 100) budget = budget * 100 / (slowest > 10 ? slowest : 10);
    max_cycles = 100_000 + longint'(test_runs) * budget;
    $display("watchdog: %0d cycles for %0d runs of the case", max_cycles, test_runs);
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, int expect_err = ExpectOkay);
    u_apb.apb_write(addr, data, 4'hf, expect_err);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    u_apb.apb_read(addr, data, ExpectOkay);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      $fatal(1, "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data,
             value, mask);
    end
  endtask

  task automatic expect_status(bit busy, int queued, int records, string what);
    reg_expect(RegStatus, {24'h0, 3'(records), 3'(queued), 1'b0, busy}, 32'hfd, what);
  endtask

  task automatic write_staging(job_t job);
    reg_write(RegLeftBase, 32'(job.left_base));
    reg_write(RegLeftStride, 32'(job.left_stride));
    reg_write(RegRightBase, 32'(job.right_base));
    reg_write(RegRightStride, 32'(job.right_stride));
    reg_write(RegOutBase, 32'(job.out_base));
    reg_write(RegOutStride, 32'(job.out_stride));
    reg_write(RegSize, 32'(job.height) << 16 | 32'(job.width));
    reg_write(RegMatch, match_word(job));
    reg_write(RegTag, 32'(job.tag));
  endtask

  task automatic expect_staging(job_t job, string what);
    reg_expect(RegLeftBase, 32'(job.left_base), '1, what);
    reg_expect(RegLeftStride, 32'(job.left_stride), '1, what);
    reg_expect(RegRightBase, 32'(job.right_base), '1, what);
    reg_expect(RegRightStride, 32'(job.right_stride), '1, what);
    reg_expect(RegOutBase, 32'(job.out_base), '1, what);
    reg_expect(RegOutStride, 32'(job.out_stride), '1, what);
    reg_expect(RegSize, 32'(job.height) << 16 | 32'(job.width), '1, what);
    reg_expect(RegMatch, match_word(job), '1, what);
    reg_expect(RegTag, 32'(job.tag), '1, what);
  endtask

  task automatic push(int expect_err = ExpectOkay);
    longint unsigned previous_access;
    previous_access = ctrl_access_cycle;
    reg_write(RegCtrl, CtrlPush, expect_err);
    if (ctrl_access_cycle == previous_access) $fatal(1, "push: the access cycle of the write was not seen");
    push_cycle = ctrl_access_cycle;
    if (!jobs_open) open_cycle = u_mem.cycle;
    jobs_open = 1'b1;
  endtask

  task automatic wait_irq_rise();
    while (irq_rise_armed) @(posedge clk);
  endtask

  // Arm the rise detector once a W1C has taken irq_o low
  task automatic rearm_irq_rise(string what);
    repeat (4) begin
      if (irq === 1'b0) break;
      @(posedge clk);
    end
    if (irq !== 1'b0) $fatal(1, "%s: irq_o stays high after the W1C of IRQ_STATUS", what);
    irq_rise_armed = 1'b1;
  endtask

  task automatic wait_record();
    logic [31:0] data;
    if (!poll_mode) wait_irq_rise();
    forever begin
      reg_read(RegCplInfo, data);
      if (data[31]) break;
      if (!poll_mode) $fatal(1, "completion: irq_o rose with no completion record");
      clocks(20);
    end
  endtask

  task automatic pop_record(string what);
    reg_read(RegCplInfo, cpl_info);
    reg_read(RegCplAddr, cpl_addr);
    reg_read(RegCplCycles, cpl_cycles);
    if (!cpl_info[31]) $fatal(1, "%s: no completion record to pop", what);
    reg_write(RegCplPop, 32'h0);
    $display("%s: record tag 0x%04h result %0d address 0x%08h cycles %0d", what, cpl_info[15:0],
             cpl_info[18:16], cpl_addr, cpl_cycles);
  endtask

  task automatic expect_record(int unsigned tag, int result, logic [31:0] addr, string what);
    pop_record(what);
    if (cpl_info[15:0] !== 16'(tag) || int'(cpl_info[18:16]) != result || cpl_addr !== addr) begin
      $fatal(1, "%s: record tag 0x%04h result %0d address 0x%08h, expected 0x%04h, %0d and 0x%08h", what,
             cpl_info[15:0], cpl_info[18:16], cpl_addr, tag, result, addr);
    end
  endtask

  task automatic expect_empty_fifo(string what);
    reg_expect(RegCplInfo, 32'h0, '1, what);
    reg_expect(RegCplAddr, 32'h0, '1, what);
    reg_expect(RegCplCycles, 32'h0, '1, what);
  endtask

  task automatic clear_irq(logic [31:0] causes, string what);
    reg_expect(RegIrqStatus, causes, 32'h7, what);
    reg_write(RegIrqStatus, 32'h7);
    reg_expect(RegIrqStatus, 32'h0, 32'h7, what);
    if (!poll_mode) rearm_irq_rise(what);
  endtask

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    jobs_open = 1'b0;
    clocks(cycles);
    rst_n <= 1'b1;
  endtask

  // Identity, build parameters and reset values, then every staging bit
  task automatic check_registers();
    logic [31:0] data;
    reg_expect(RegId, SgmIdValue, '1, "registers");
    reg_expect(RegConfig, 32'(MAX_WIDTH) << 16 | 32'(MAX_DISP), 32'h07ff_00ff, "registers");
    expect_status(1'b0, 0, 0, "registers after reset");
    reg_expect(RegSticky, 32'h0, 32'h1, "registers after reset");
    reg_expect(RegIrqStatus, 32'h0, 32'h7, "registers after reset");
    reg_expect(RegIrqEnable, 32'h0, 32'h7, "registers after reset");
    expect_empty_fifo("registers after reset");
    for (logic [11:0] addr = RegLeftBase; addr <= RegTag; addr += 4) begin
      reg_expect(addr, 32'h0, '1, "staging after reset");
      reg_write(addr, '1);
      reg_expect(addr, addr == RegMatch ? MatchMask : addr == RegTag ? TagMask : '1, '1, "staging all ones");
      reg_write(addr, 32'h0);
    end
    if (irq !== 1'b0) $fatal(1, "registers: irq_o is %0b after reset", irq);

    // Byte strobes, unmapped offsets and write-only registers
    reg_write(RegLeftBase, '1);
    u_apb.apb_write(RegLeftBase, 32'h1234_5678, 4'b0101, ExpectOkay);
    reg_expect(RegLeftBase, 32'hff34_ff78, '1, "staging byte strobes");
    reg_write(RegLeftBase, 32'h0);
    u_apb.apb_read(12'h01c, data, ExpectError);
    if (data !== 32'h0) $fatal(1, "registers: unmapped offset 0x01c reads 0x%08h", data);
    u_apb.apb_write(12'h064, '1, 4'hf, ExpectError);
    u_apb.apb_read(12'h800, data, ExpectError);
    reg_expect(RegCtrl, 32'h0, '1, "registers");
    reg_write(RegCplPop, 32'h0);
    expect_status(1'b0, 0, 0, "registers, pop of an empty FIFO");
  endtask

  // ===========================================================================
  // Memory checks
  // ===========================================================================

  // Map words get the inverse of their expected value and the row padding
  // the model's poison byte, so a word that is never written cannot match
  task automatic poison_map(job_t job);
    longint unsigned addr;
    logic [15:0]     word;
    for (longint unsigned y = 0; y < job.height; y++) begin
      for (longint unsigned x = 0; x < job.width; x++) begin
        addr = job.out_base + y * job.out_stride + 2 * x;
        word = ~expected[job.first_word+y*job.width+x];
        u_mem.put_byte(33'(addr), word[7:0]);
        u_mem.put_byte(33'(addr + 1), word[15:8]);
      end
      for (longint unsigned x = 2 * job.width; x < job.out_stride; x++) begin
        u_mem.put_byte(33'(job.out_base + y * job.out_stride + x), PoisonByte);
      end
    end
  endtask

  task automatic compare_map(job_t job, string what);
    longint unsigned addr;
    logic [15:0]     got;
    logic [15:0]     want;
    logic [7:0]      pad;
    longint unsigned errors;
    longint unsigned pad_errors;
    errors     = 0;
    pad_errors = 0;
    for (longint unsigned y = 0; y < job.height; y++) begin
      for (longint unsigned x = 0; x < job.width; x++) begin
        addr = job.out_base + y * job.out_stride + 2 * x;
        got  = {u_mem.get_byte(33'(addr + 1)), u_mem.get_byte(33'(addr))};
        want = expected[job.first_word+y*job.width+x];
        if (got === want) continue;
        errors++;
        if (errors <= ShownDiffs) begin
          $display("%s: map word (x %0d, y %0d) is 0x%04h, expected 0x%04h", what, x, y, got, want);
        end
      end
      for (longint unsigned x = 2 * job.width; x < job.out_stride; x++) begin
        pad = u_mem.get_byte(33'(job.out_base + y * job.out_stride + x));
        if (pad === PoisonByte) continue;
        pad_errors++;
        if (pad_errors <= ShownDiffs) begin
          $display("%s: padding byte %0d of map row %0d is 0x%02h, written past the row", what, x, y, pad);
        end
      end
    end
    if (errors != 0 || pad_errors != 0) begin
      $fatal(1, "%s: %0d of %0d map words differ and %0d padding bytes were written", what, errors,
             job_pixels(job), pad_errors);
    end
    $display("%s: %0d map words match", what, job_pixels(job));
  endtask

  // Every stored memory word lies in a buffer of the case
  task automatic check_stray_words(string what);
    longint unsigned addr;
    bit              in_case;
    longint unsigned strays;
    strays = 0;
    foreach (u_mem.mem[word]) begin
      addr   = longint'(word) * BeatBytes;
      in_case = 1'b0;
      foreach (jobs[i]) begin
        in_case |= in_buffer(addr, jobs[i].left_base & ~64'hf, jobs[i].left_stride, jobs[i].height);
        in_case |= in_buffer(addr, jobs[i].right_base & ~64'hf, jobs[i].right_stride, jobs[i].height);
        in_case |= in_buffer(addr, jobs[i].out_base & ~64'hf, jobs[i].out_stride, jobs[i].height);
      end
      if (in_case) continue;
      strays++;
      if (strays <= ShownDiffs) $display("%s: memory word at 0x%09h lies in no buffer", what, addr);
    end
    if (strays != 0) $fatal(1, "%s: %0d memory words lie outside the buffers", what, strays);
  endtask

  task automatic expect_idle_bus(string what);
    if (u_mem.outstanding_reads() != 0 || u_mem.outstanding_writes() != 0 ||
        u_mem.pending_wbeats() != 0) begin
      $fatal(1, "%s: %0d reads, %0d writes and %0d W beats outstanding after the completion record", what,
             u_mem.outstanding_reads(), u_mem.outstanding_writes(), u_mem.pending_wbeats());
    end
    if (arvalid || awvalid || wvalid) $fatal(1, "%s: a VALID is high after the completion record", what);
  endtask

  // Legal rows of each stream: the left frame for ARID 0, the right frame
  // for ARID 1 and the map rows for writes
  function automatic void add_windows(job_t job);
    u_mem.win_add({job.name, " left frame"}, DirRead, 'b01, 33'(job.left_base), 33'(job.left_stride),
                  job.height, job.width);
    u_mem.win_add({job.name, " right frame"}, DirRead, 'b10, 33'(job.right_base), 33'(job.right_stride),
                  job.height, job.width);
    u_mem.win_add({job.name, " map"}, DirWrite, 'b00, 33'(job.out_base), 33'(job.out_stride), job.height,
                  2 * job.width);
    u_mem.win_on = 1'b1;
  endfunction

  // ===========================================================================
  // Bus log
  // ===========================================================================

  localparam int unsigned LoggedJobs = 8;
  localparam int          NoJob      = -1;

  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
    bit              write;
    int              job;
  } bus_event_t;

  bit              bus_log_on = 1'b0;
  bus_event_t      burst_starts[$];
  bus_event_t      burst_ends[$];
  longint unsigned read_open[2][$];
  longint unsigned write_open[$];
  logic            last_arvalid = 1'b0;
  logic            last_arready = 1'b0;
  logic            last_awvalid = 1'b0;
  logic            last_awready = 1'b0;
  longint unsigned job_left_beats[LoggedJobs];
  longint unsigned job_right_beats[LoggedJobs];
  longint unsigned job_write_beats[LoggedJobs];
  longint unsigned error_cycle    = 0;
  longint unsigned error_addr     = 0;
  bit              error_write    = 1'b0;
  int unsigned     error_others   = 0;
  bit              watch_on       = 1'b0;
  bit              watch_write    = 1'b0;
  longint unsigned watch_lo       = 0;
  longint unsigned watch_hi       = 0;
  longint unsigned watch_cycle    = 0;
  longint unsigned reset_cycles   = 0;

  function automatic int job_of(longint unsigned addr);
    foreach (jobs[i]) begin
      if (in_buffer(addr, jobs[i].left_base, jobs[i].left_stride, jobs[i].height) ||
          in_buffer(addr, jobs[i].right_base, jobs[i].right_stride, jobs[i].height) ||
          in_buffer(addr, jobs[i].out_base, jobs[i].out_stride, jobs[i].height)) return i;
    end
    return NoJob;
  endfunction

  function automatic void bus_log_clear();
    burst_starts.delete();
    burst_ends.delete();
    foreach (job_left_beats[i]) begin
      job_left_beats[i]  = 0;
      job_right_beats[i] = 0;
      job_write_beats[i] = 0;
    end
    error_cycle  = 0;
    error_addr   = 0;
    error_write  = 1'b0;
    error_others = 0;
    bus_log_on   = 1'b1;
  endfunction

  function automatic void watch_bursts(bit write, longint unsigned lo, longint unsigned hi);
    watch_write = write;
    watch_lo    = lo;
    watch_hi    = hi;
    watch_cycle = 0;
    watch_on    = 1'b1;
  endfunction

  function automatic void log_event(bit is_end, longint unsigned addr, bit write);
    bus_event_t entry;
    if (!bus_log_on) return;
    entry.cycle = u_mem.cycle;
    entry.addr  = addr;
    entry.write = write;
    entry.job   = job_of(addr);
    if (is_end) burst_ends.push_back(entry);
    else burst_starts.push_back(entry);
  endfunction

  function automatic void note_error(longint unsigned addr, bit write);
    if (error_cycle != 0) return;
    error_cycle  = u_mem.cycle;
    error_addr   = addr;
    error_write  = write;
    error_others = read_open[0].size() + read_open[1].size() + write_open.size() - 1;
  endfunction

  function automatic void watch_handshake(longint unsigned addr, bit write);
    if (!watch_on || write != watch_write || addr < watch_lo || addr >= watch_hi) return;
    watch_cycle = u_mem.cycle;
    watch_on    = 1'b0;
  endfunction

  // The memory model checks the AXI outputs in reset too. PREADY is
  // checked here as well, because the reset tests hold an APB access in
  // the first reset cycle.
  always @(posedge clk) begin : bus_monitor
    longint unsigned addr;
    int              job;
    if (!rst_n) begin
      if (pready !== 1'b0 || arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0 ||
          rready !== 1'b0) begin
        $fatal(1, "reset: PREADY %b ARVALID %b AWVALID %b WVALID %b BREADY %b RREADY %b in reset cycle %0d",
               pready, arvalid, awvalid, wvalid, bready, rready, u_mem.cycle);
      end
      reset_cycles++;
      read_open[0].delete();
      read_open[1].delete();
      write_open.delete();
      last_arvalid = 1'b0;
      last_awvalid = 1'b0;
    end else begin

      // Burst starts
      if (arvalid && !(last_arvalid && !last_arready)) log_event(1'b0, longint'(araddr), 1'b0);
      if (awvalid && !(last_awvalid && !last_awready)) log_event(1'b0, longint'(awaddr), 1'b1);
      last_arvalid = arvalid;
      last_arready = arready;
      last_awvalid = awvalid;
      last_awready = awready;

      // Address handshakes
      if (arvalid && arready) begin
        if (arid > 1) $fatal(1, "bus log: ARID %0d", arid);
        read_open[arid[0]].push_back(longint'(araddr));
        watch_handshake(longint'(araddr), 1'b0);
      end
      if (awvalid && awready) begin
        write_open.push_back(longint'(awaddr));
        job = job_of(longint'(awaddr));
        if (job >= 0 && job < LoggedJobs) job_write_beats[job] += longint'(awlen) + 1;
        watch_handshake(longint'(awaddr), 1'b1);
      end

      // Responses, in order within each ID
      if (rvalid && rready) begin
        if (rid > 1 || read_open[rid[0]].size() == 0) begin
          $fatal(1, "bus log: R beat of ID %0d with no burst", rid);
        end
        addr = read_open[rid[0]][0];
        job  = job_of(addr);
        if (job >= 0 && job < LoggedJobs) begin
          if (rid[0]) job_right_beats[job]++;
          else job_left_beats[job]++;
        end
        if (rresp != 2'b00) note_error(addr, 1'b0);
        if (rlast) begin
          void'(read_open[rid[0]].pop_front());
          log_event(1'b1, addr, 1'b0);
        end
      end
      if (bvalid && bready) begin
        if (write_open.size() == 0) $fatal(1, "bus log: B response with no burst");
        addr = write_open[0];
        if (bresp != 2'b00) note_error(addr, 1'b1);
        void'(write_open.pop_front());
        log_event(1'b1, addr, 1'b1);
      end
    end
  end

  function automatic int unsigned starts_between(longint unsigned first, longint unsigned last, int job);
    int unsigned count;
    count = 0;
    foreach (burst_starts[i]) begin
      if (burst_starts[i].cycle < first || burst_starts[i].cycle > last) continue;
      if (job != NoJob && burst_starts[i].job != job) continue;
      count++;
    end
    return count;
  endfunction

  // No burst starts from the sixth cycle after a failure or an abort up to
  // the completion cycle of the job
  task automatic expect_quiet(longint unsigned from, longint unsigned completion, string what);
    int unsigned count;
    count = starts_between(from + u_mem.quiet_slack, completion, NoJob);
    if (count != 0) begin
      foreach (burst_starts[i]) begin
        if (burst_starts[i].cycle >= from + u_mem.quiet_slack && burst_starts[i].cycle <= completion) begin
          $display("%s: burst at 0x%09h started in cycle %0d", what, burst_starts[i].addr,
                   burst_starts[i].cycle);
        end
      end
      $fatal(1, "%s: %0d bursts started from cycle %0d to the completion cycle %0d", what, count,
             from + u_mem.quiet_slack, completion);
    end
  endtask

  // Exact beat counts of one job, taken by address
  task automatic check_job_traffic(int index, string what);
    longint unsigned want_rd;
    longint unsigned want_wr;
    if (index >= LoggedJobs) $fatal(1, "%s: job %0d is past the bus log", what, index);
    want_rd = longint'(jobs[index].height) * row_beats(jobs[index].width);
    want_wr = longint'(jobs[index].height) * row_beats(2 * jobs[index].width);
    if (job_left_beats[index] != want_rd || job_right_beats[index] != want_rd ||
        job_write_beats[index] != want_wr) begin
      $fatal(1, "%s: %0d left, %0d right and %0d write beats, the job needs %0d, %0d and %0d", what,
             job_left_beats[index], job_right_beats[index], job_write_beats[index], want_rd, want_rd,
             want_wr);
    end
  endtask

  // ===========================================================================
  // Traffic and figures
  // ===========================================================================

  function automatic void traffic_mark();
    mark_rd_left    = u_mem.rd_beats_id[0];
    mark_rd_right   = u_mem.rd_beats_id[1];
    mark_wr_beats   = u_mem.wr_beats;
    mark_wr_bytes   = u_mem.wr_strobe_bytes;
    mark_handshakes = u_mem.handshakes;
  endfunction

  // Each frame byte is read once and each map word written once, so the
  // beat counts are exact for 16-byte aligned rows
  task automatic check_traffic(int first, int last, string what, int runs = 1);
    longint unsigned want_rd;
    longint unsigned want_wr;
    longint unsigned want_bytes;
    longint unsigned pixels;
    longint unsigned bytes;
    want_rd    = 0;
    want_wr    = 0;
    want_bytes = 0;
    pixels     = 0;
    for (int i = first; i <= last; i++) begin
      want_rd += runs * longint'(jobs[i].height) * row_beats(jobs[i].width);
      want_wr += runs * longint'(jobs[i].height) * row_beats(2 * jobs[i].width);
      want_bytes += runs * 2 * job_pixels(jobs[i]);
      pixels += runs * job_pixels(jobs[i]);
    end
    if (u_mem.rd_beats_id[0] - mark_rd_left != want_rd ||
        u_mem.rd_beats_id[1] - mark_rd_right != want_rd) begin
      $fatal(1, "%s: %0d left and %0d right read beats, each frame needs exactly %0d", what,
             u_mem.rd_beats_id[0] - mark_rd_left, u_mem.rd_beats_id[1] - mark_rd_right, want_rd);
    end
    if (u_mem.wr_beats - mark_wr_beats != want_wr ||
        u_mem.wr_strobe_bytes - mark_wr_bytes != want_bytes) begin
      $fatal(1, "%s: %0d write beats with %0d strobed bytes, the map needs exactly %0d beats and %0d bytes",
             what, u_mem.wr_beats - mark_wr_beats, u_mem.wr_strobe_bytes - mark_wr_bytes, want_wr,
             want_bytes);
    end
    bytes = (2 * want_rd + want_wr) * BeatBytes;
    $display("%s: traffic %0d bytes, %0d.%03d bytes per pixel", what, bytes, bytes / pixels,
             bytes * 1000 / pixels % 1000);
  endtask

  function automatic real bytes_per_pixel(job_t job);
    longint unsigned beats;
    beats = u_mem.rd_beats_id[0] - mark_rd_left + u_mem.rd_beats_id[1] - mark_rd_right +
            u_mem.wr_beats - mark_wr_beats;
    return real'(beats * BeatBytes) / real'(job_pixels(job));
  endfunction

  // The step clocks bound every job from below. The upper bound is the time
  // the testbench saw from the push to the record.
  task automatic check_cycles(job_t job, longint unsigned seen_cycle, string what);
    if (longint'(cpl_cycles) < step_cycles(job)) begin
      $fatal(1, "%s: CPL_CYCLES %0d is below the %0d clocks of the steps alone", what, cpl_cycles,
             step_cycles(job));
    end
    if (longint'(cpl_cycles) > seen_cycle - push_cycle) begin
      $fatal(1, "%s: CPL_CYCLES %0d exceeds the %0d cycles from the push to the record", what, cpl_cycles,
             seen_cycle - push_cycle);
    end
  endtask

  // irq_o rises one cycle after the record, counted from the completion
  // cycle, which is the push cycle plus CPL_CYCLES for a push to an idle
  // engine. One more cycle is allowed for the edge at which the testbench
  // samples.
  task automatic check_irq_delay(longint unsigned completion, string what);
    longint unsigned delay;
    delay = irq_rise_cycle - completion;
    if (irq_rise_cycle <= completion || delay > 2) begin
      $fatal(1, "%s: irq_o rose at cycle %0d, the completion cycle is %0d", what, irq_rise_cycle, completion);
    end
  endtask

  task automatic figure(string name, real value, real target, bit whole);
    string verdict;
    verdict = value <= target ? "PASS" : "FAIL";
    if (whole) $display("figure: %s %0d target %0d %s", name, longint'(value), longint'(target), verdict);
    else $display("figure: %s %0.3f target %0.3f %s", name, value, target, verdict);
    if (value > target) figures_missed++;
  endtask

  task automatic print_perf(job_t job, string what);
    $display("perf: %s width %0d height %0d ndisp %0d cycles %0d step_cycles %0d bytes_per_pixel %0.3f", what,
             job.width, job.height, job.ndisp, cpl_cycles, step_cycles(job), bytes_per_pixel(job));
  endtask

  // ===========================================================================
  // Job runs
  // ===========================================================================

  // Push one job to the idle engine and check its record, bus and map
  task automatic run_job(int index, string what);
    job_t            job;
    longint unsigned seen_cycle;
    job = jobs[index];
    u_mem.win_clear();
    add_windows(job);
    poison_map(job);
    traffic_mark();
    write_staging(job);
    expect_staging(job, what);
    if (!poll_mode) irq_rise_armed = 1'b1;
    push();
    wait_record();
    seen_cycle = u_mem.cycle;
    expect_idle_bus(what);
    expect_status(1'b0, 0, 1, what);
    expect_record(job.tag, ResDone, 32'h0, what);
    expect_empty_fifo(what);
    jobs_open = 1'b0;
    check_cycles(job, seen_cycle, what);
    if (!poll_mode) check_irq_delay(push_cycle + cpl_cycles, what);
    clear_irq(32'h1, what);
    check_traffic(index, index, what);
    print_perf(job, what);
    compare_map(job, what);
  endtask

  // ===========================================================================
  // Bus configuration from plusargs
  // ===========================================================================

  function automatic int unsigned name_hash(string name);
    logic [31:0] h;
    h = 32'h811c_9dc5;
    for (int i = 0; i < name.len(); i++) h = (h ^ 32'(name[i])) * 32'h0100_0193;
    return h;
  endfunction

  task automatic configure_bus();
    string       seed_name;
    int unsigned value;
    if ($value$plusargs("seed_name=%s", seed_name)) u_mem.seed = name_hash(seed_name);
    if ($value$plusargs("rd_latency=%d", value)) u_mem.rd_latency = value;
    if ($value$plusargs("wr_latency=%d", value)) u_mem.wr_latency = value;
    if ($value$plusargs("ready_pct=%d", value)) begin
      if (value < 1 || value > 100) $fatal(1, "tb: +ready_pct=%0d is outside 1 to 100", value);
      u_mem.awready_pct = value;
      u_mem.wready_pct  = value;
      u_mem.arready_pct = value;
      u_mem.rvalid_pct  = value;
      u_mem.bvalid_pct  = value;
    end
    if ($test$plusargs("reorder")) u_mem.reorder = 1'b1;
    if ($test$plusargs("interleave")) u_mem.interleave = 1'b1;
    if ($test$plusargs("axi_trace")) u_mem.trace = 1'b1;
    if ($test$plusargs("poll")) poll_mode = 1'b1;
    u_apb.idle_cycles = 1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int unsigned test_runs = 1;

  // A left-edge case must hold invalid words in at least half of its first
  // columns, or it does not reach the pixels where d > x
  task automatic expect_left_edge(job_t job, int unsigned columns);
    longint unsigned invalid;
    invalid = 0;
    for (longint unsigned y = 0; y < job.height; y++) begin
      for (longint unsigned x = 0; x < columns; x++) begin
        if (expected[job.first_word+y*job.width+x] == InvalidWord) invalid++;
      end
    end
    $display("case: job %s has %0d invalid words in columns 0 to %0d", job.name, invalid, columns - 1);
    if (2 * invalid < longint'(columns) * job.height) begin
      $fatal(1, "case: job %s has too few invalid words at the left edge for +left_edge=%0d", job.name,
             columns);
    end
  endtask

  // Each job of the case alone, from an idle engine
  task automatic test_case_job();
    string       name;
    real         target;
    int unsigned columns;
    if ($value$plusargs("left_edge=%d", columns)) foreach (jobs[i]) expect_left_edge(jobs[i], columns);
    foreach (jobs[i]) begin
      run_job(i, {"job ", jobs[i].name});
      if ($value$plusargs("figure_cycles=%s", name)) begin
        if (!$value$plusargs("target_cycles=%f", target)) $fatal(1, "figure: +target_cycles is missing");
        figure(name, real'(cpl_cycles), target, 1'b1);
      end
      if ($value$plusargs("figure_bytes=%s", name)) begin
        if (!$value$plusargs("target_bytes=%f", target)) $fatal(1, "figure: +target_bytes is missing");
        figure(name, bytes_per_pixel(jobs[i]), target, 1'b0);
      end
    end
    check_stray_words("case");
    if (figures_missed != 0) $fatal(1, "figure: %0d figures miss their targets", figures_missed);
  endtask

  // Every job of the case queued at once. A queued job starts in the cycle
  // after the record of the job before it, so the irq_o rises lie exactly
  // CPL_CYCLES apart.
  task automatic test_back_to_back();
    longint unsigned first_push;
    longint unsigned last_rise;
    longint unsigned seen_cycle;
    string           what;
    if (jobs.size() < 2 || jobs.size() > MaxJobs) begin
      $fatal(1, "back to back: the case holds %0d jobs, the test needs 2 to %0d", jobs.size(), MaxJobs);
    end
    if (poll_mode) $fatal(1, "back to back: the test times the jobs by irq_o and cannot poll");
    u_mem.win_clear();
    foreach (jobs[i]) begin
      add_windows(jobs[i]);
      poison_map(jobs[i]);
    end
    traffic_mark();

    foreach (jobs[i]) begin
      write_staging(jobs[i]);
      expect_staging(jobs[i], "back to back");
      if (i == 0) irq_rise_armed = 1'b1;
      push();
      if (i == 0) first_push = push_cycle;
    end
    expect_status(1'b1, jobs.size() - 1, 0, "back to back, after the pushes");

    foreach (jobs[i]) begin
      what = $sformatf("back to back job %0d (%s)", i, jobs[i].name);
      wait_irq_rise();
      seen_cycle = u_mem.cycle;
      clear_irq(32'h1, what);
      expect_record(jobs[i].tag, ResDone, 32'h0, what);
      if (longint'(cpl_cycles) < step_cycles(jobs[i])) begin
        $fatal(1, "%s: CPL_CYCLES %0d is below the %0d clocks of the steps alone", what, cpl_cycles,
               step_cycles(jobs[i]));
      end
      if (i == 0) begin
        push_cycle = first_push;
        check_irq_delay(first_push + cpl_cycles, what);
      end else if (irq_rise_cycle - last_rise != longint'(cpl_cycles)) begin
        $fatal(1, "%s: irq_o rose %0d cycles after the last rise, but the job took %0d cycles", what,
               irq_rise_cycle - last_rise, cpl_cycles);
      end
      last_rise = irq_rise_cycle;
      $display("perf: %s width %0d height %0d ndisp %0d cycles %0d step_cycles %0d", what, jobs[i].width,
               jobs[i].height, jobs[i].ndisp, cpl_cycles, step_cycles(jobs[i]));
    end
    expect_status(1'b0, 0, 0, "back to back, at the end");
    expect_empty_fifo("back to back, at the end");
    jobs_open = 1'b0;
    expect_idle_bus("back to back");
    check_traffic(0, jobs.size() - 1, "back to back");
    foreach (jobs[i]) compare_map(jobs[i], $sformatf("back to back job %0d (%s)", i, jobs[i].name));
    check_stray_words("back to back");
  endtask

  // An error response ends the job BUS_ERROR with the failing burst's
  // address and no burst from the sixth cycle on. The same job then runs
  // again to DONE, so nothing of the failed job may linger.
  task automatic test_bus_error();
    job_t        job;
    string       channel;
    int unsigned nth;
    bit          on_write;
    job = jobs[0];
    if (!$value$plusargs("error_on=%s", channel)) channel = "left";
    if (!$value$plusargs("error_nth=%d", nth)) nth = 3;
    on_write = channel == "write";
    if (!on_write && channel != "left" && channel != "right") $fatal(1, "bus error: +error_on=%s", channel);

    u_mem.win_clear();
    add_windows(job);
    poison_map(job);
    if (on_write) begin
      u_mem.inj_b_on   = 1'b1;
      u_mem.inj_b_resp = RespSlverr;
      u_mem.inj_b_lo   = 33'(job.out_base);
      u_mem.inj_b_hi   = 33'(job.out_base + job.out_stride * job.height);
      u_mem.inj_b_nth  = nth;
      u_mem.inj_b_arm = u_mem.inj_b_arm + 1;
    end else begin
      u_mem.inj_r_on   = 1'b1;
      u_mem.inj_r_resp = RespDecerr;
      u_mem.inj_r_lo   = 33'(channel == "left" ? job.left_base : job.right_base);
      u_mem.inj_r_hi   = 33'(channel == "left" ? job.left_base + job.left_stride * job.height :
                                                 job.right_base + job.right_stride * job.height);
      u_mem.inj_r_ids  = channel == "left" ? 'b01 : 'b10;
      u_mem.inj_r_nth  = nth;
      u_mem.inj_r_arm = u_mem.inj_r_arm + 1;
    end
    write_staging(job);
    if (!poll_mode) irq_rise_armed = 1'b1;
    push();
    wait_record();
    expect_idle_bus("bus error");
    if (on_write ? !u_mem.inj_b_fired : !u_mem.inj_r_fired) $fatal(1, "bus error: the error was never given");
    expect_record(job.tag, ResBusError, on_write ? 32'(u_mem.inj_b_addr) : 32'(u_mem.inj_r_addr),
                  "bus error");
    jobs_open = 1'b0;
    clear_irq(32'h2, "bus error");
    u_mem.inj_r_on = 1'b0;
    u_mem.inj_b_on = 1'b0;
    u_mem.inj_r_arm = u_mem.inj_r_arm + 1;
    u_mem.inj_b_arm = u_mem.inj_b_arm + 1;

    run_job(0, "after the bus error");
    check_stray_words("bus error");
  endtask

  // An abort ends the active job ABORTED and drains it like an error
  task automatic test_abort();
    job_t        job;
    int unsigned delay;
    job = jobs[0];
    if (!$value$plusargs("abort_after=%d", delay)) delay = 2000;
    u_mem.win_clear();
    add_windows(job);
    poison_map(job);
    write_staging(job);
    if (!poll_mode) irq_rise_armed = 1'b1;
    push();
    clocks(int'(delay));
    expect_status(1'b1, 0, 0, "abort, before the abort");
    reg_write(RegCtrl, CtrlAbort);
    u_mem.quiet_from_ext = ctrl_access_cycle + u_mem.quiet_slack;
    wait_record();
    expect_idle_bus("abort");
    expect_record(job.tag, ResAborted, 32'h0, "abort");
    jobs_open = 1'b0;
    clear_irq(32'h4, "abort");
    u_mem.quiet_from_ext = 0;

    run_job(0, "after the abort");
    check_stray_words("abort");
  endtask

  // A descriptor that breaks one rule ends INVALID one cycle after its
  // start with no bus traffic. Late records are counted and reported at the
  // end, so that one run shows every rule.
  function automatic job_t break_rule(job_t job, string rule);
    job_t broken;
    broken = job;
    case (rule)
      "ndisp_step":         broken.ndisp = job.ndisp - 8;
      "ndisp_over":         broken.ndisp = MAX_DISP + 16;
      "width_under":        broken.width = job.ndisp - 1;
      "width_over":         broken.width = MAX_WIDTH + 16;
      "height_under":       broken.height = MinHeight - 1;
      "height_over":        broken.height = 4096;
      "p1_zero":            broken.p1 = 0;
      "p2_under_p1": begin
        broken.p1 = 20;
        broken.p2 = 19;
      end
      "left_align":         broken.left_base = job.left_base + 8;
      "right_stride_align": broken.right_stride = job.right_stride + 4;
      "left_stride_short":  broken.left_stride = job.width - 1;
      "out_stride_short":   broken.out_stride = 2 * job.width - 16;
      "out_past_4g":        broken.out_base = 64'h1_0000_0000 - job.out_stride * job.height + 16;
      default:              $fatal(1, "invalid: no rule %s", rule);
    endcase
    return broken;
  endfunction

  task automatic wait_records(int count);
    logic [31:0] data;
    forever begin
      reg_read(RegStatus, data);
      if (int'(data[7:5]) >= count) break;
      clocks(20);
    end
  endtask

  // Interface datasheet, section 4.2
  localparam int unsigned InvalidCplCycles = 7;

  task automatic test_invalid();
    job_t        broken;
    job_t        again;
    string       rules[$];
    string       what;
    int unsigned late;
    rules = '{"ndisp_step", "ndisp_over", "width_under", "width_over", "height_under", "height_over",
              "p1_zero", "p2_under_p1", "left_align", "right_stride_align", "left_stride_short",
              "out_stride_short", "out_past_4g"};
    late  = 0;
    u_mem.win_clear();
    u_mem.win_on = 1'b1;
    foreach (rules[i]) begin
      what       = {"invalid ", rules[i]};
      broken     = break_rule(jobs[0], rules[i]);
      broken.tag = 16'h0e00 + i;
      traffic_mark();
      write_staging(broken);
      if (!poll_mode) irq_rise_armed = 1'b1;
      push();
      wait_record();
      expect_record(broken.tag, ResInvalid, 32'h0, what);
      jobs_open = 1'b0;
      if (cpl_cycles != InvalidCplCycles) begin
        $display("%s: CPL_CYCLES %0d, but the record is due six cycles after the start (%0d)", what,
                 cpl_cycles, InvalidCplCycles);
        late++;
      end else if (!poll_mode) begin
        check_irq_delay(push_cycle + cpl_cycles, what);
      end
      if (u_mem.handshakes != mark_handshakes) $fatal(1, "%s: the job made bus handshakes", what);
      clear_irq(32'h2, what);
    end

    // An invalid job between two queued jobs leaves the queue as it is
    add_windows(jobs[0]);
    poison_map(jobs[0]);
    traffic_mark();
    broken     = break_rule(jobs[0], "ndisp_step");
    broken.tag = 16'h0eff;
    write_staging(jobs[0]);
    push();
    write_staging(broken);
    push();
    again     = jobs[0];
    again.tag = jobs[0].tag ^ 16'h8000;
    write_staging(again);
    push();
    expect_status(1'b1, 2, 0, "invalid in the queue");
    wait_records(3);
    expect_record(jobs[0].tag, ResDone, 32'h0, "invalid in the queue, first job");
    expect_record(broken.tag, ResInvalid, 32'h0, "invalid in the queue");
    expect_record(again.tag, ResDone, 32'h0, "invalid in the queue, last job");
    jobs_open = 1'b0;
    if (longint'(cpl_cycles) < step_cycles(jobs[0])) begin
      $fatal(1, "invalid in the queue: CPL_CYCLES %0d is below the %0d clocks of the steps", cpl_cycles,
             step_cycles(jobs[0]));
    end
    clear_irq(32'h3, "invalid in the queue");
    expect_idle_bus("invalid in the queue");
    check_traffic(0, 0, "invalid in the queue", 2);
    compare_map(jobs[0], "invalid in the queue");
    check_stray_words("invalid");
    if (late != 0) $fatal(1, "invalid: %0d of %0d invalid jobs wrote their record off time", late, rules.size());
  endtask

  // Five pushes fill the engine and the queue, and a sixth is refused. A
  // job pushed while the completion FIFO is full waits for a pop.
  task automatic test_queue_full();
    job_t            job;
    longint unsigned handshakes;
    job = jobs[0];
    u_mem.win_clear();
    add_windows(job);
    poison_map(job);
    traffic_mark();
    write_staging(job);
    for (int k = 0; k < int'(MaxJobs); k++) begin
      reg_write(RegTag, 32'(job.tag + k));
      push();
    end
    expect_status(1'b1, SgmQueueDepth, 0, "queue full");
    reg_write(RegTag, 32'(job.tag + 16'h0f0));
    push(ExpectError);
    reg_expect(RegSticky, 32'h1, 32'h1, "queue full");
    reg_write(RegSticky, 32'h1);
    reg_expect(RegSticky, 32'h0, 32'h1, "queue full");

    wait_records(SgmCplDepth);
    expect_status(1'b0, 0, SgmCplDepth, "completion FIFO full");
    reg_write(RegTag, 32'(job.tag + MaxJobs));
    push();
    handshakes = u_mem.handshakes;
    clocks(200);
    expect_status(1'b0, 1, SgmCplDepth, "completion FIFO full, one queued");
    if (u_mem.handshakes != handshakes) $fatal(1, "queue full: a job ran while the completion FIFO was full");

    expect_record(job.tag, ResDone, 32'h0, "queue full, job 0");
    wait_records(SgmCplDepth);
    for (int k = 1; k <= int'(MaxJobs); k++) begin
      expect_record(job.tag + k, ResDone, 32'h0, $sformatf("queue full, job %0d", k));
    end
    jobs_open = 1'b0;
    expect_status(1'b0, 0, 0, "queue full, at the end");
    clear_irq(32'h1, "queue full");
    expect_idle_bus("queue full");
    check_traffic(0, 0, "queue full", MaxJobs + 1);
    compare_map(job, "queue full");
    check_stray_words("queue full");
  endtask

  // PUSH and ABORT in one CTRL write end the active job ABORTED, drop the
  // queued job and run the pushed one. The quiet window of the bus model is
  // not used here, because the pushed job starts soon after the abort, so
  // the bus log checks it up to the aborted job's completion cycle.
  task automatic test_abort_push();
    job_t            job;
    int unsigned     delay;
    longint unsigned first_push;
    longint unsigned abort_cycle;
    job = jobs[0];
    if (!$value$plusargs("abort_after=%d", delay)) delay = 2000;
    u_mem.win_clear();
    add_windows(job);
    poison_map(job);
    bus_log_clear();
    write_staging(job);
    push();
    first_push = push_cycle;
    reg_write(RegTag, 32'(job.tag + 1));
    push();
    reg_write(RegTag, 32'(job.tag + 2));
    clocks(int'(delay));
    expect_status(1'b1, 1, 0, "abort and push, before the write");
    reg_write(RegCtrl, CtrlAbort | CtrlPush);
    abort_cycle = ctrl_access_cycle;
    wait_records(2);
    expect_record(job.tag, ResAborted, 32'h0, "abort and push, active job");
    expect_quiet(abort_cycle, first_push + cpl_cycles, "abort and push");
    expect_record(job.tag + 2, ResDone, 32'h0, "abort and push, pushed job");
    jobs_open = 1'b0;
    expect_status(1'b0, 0, 0, "abort and push, at the end");
    clear_irq(32'h5, "abort and push");
    expect_idle_bus("abort and push");
    compare_map(job, "abort and push");
    check_stray_words("abort and push");
  endtask

  // ===========================================================================
  // Tests: failures with jobs queued
  // ===========================================================================

  // The model's own quiet window would also stop the later jobs, so it is
  // released as soon as the failing response has been given. The bus log
  // then checks the window up to the failing job's record.
  bit              release_quiet   = 1'b0;
  bit              injected        = 1'b0;
  longint unsigned injected_addr   = 0;
  longint unsigned injected_cycle  = 0;

  always @(posedge clk) begin
    if (release_quiet && (u_mem.inj_r_cycle != 0 || u_mem.inj_b_cycle != 0)) begin
      injected       = 1'b1;
      injected_addr  = longint'(u_mem.inj_r_cycle != 0 ? u_mem.inj_r_addr : u_mem.inj_b_addr);
      injected_cycle = u_mem.inj_r_cycle != 0 ? u_mem.inj_r_cycle : u_mem.inj_b_cycle;
      release_quiet  = 1'b0;
      u_mem.inj_r_on = 1'b0;
      u_mem.inj_b_on = 1'b0;
      u_mem.inj_r_arm = u_mem.inj_r_arm + 1;
      u_mem.inj_b_arm = u_mem.inj_b_arm + 1;
    end
  end

  task automatic arm_error(job_t job, string channel, logic [1:0] resp, int unsigned nth);
    injected = 1'b0;
    if (channel == "write") begin
      u_mem.inj_b_on   = 1'b1;
      u_mem.inj_b_resp = resp;
      u_mem.inj_b_lo   = 33'(job.out_base);
      u_mem.inj_b_hi   = 33'(job.out_base + job.out_stride * job.height);
      u_mem.inj_b_nth  = nth;
      u_mem.inj_b_arm = u_mem.inj_b_arm + 1;
    end else if (channel == "left" || channel == "right") begin
      u_mem.inj_r_on   = 1'b1;
      u_mem.inj_r_resp = resp;
      u_mem.inj_r_lo   = 33'(channel == "left" ? job.left_base : job.right_base);
      u_mem.inj_r_hi   = 33'(channel == "left" ? job.left_base + job.left_stride * job.height :
                                                 job.right_base + job.right_stride * job.height);
      u_mem.inj_r_ids  = channel == "left" ? 'b01 : 'b10;
      u_mem.inj_r_nth  = nth;
      u_mem.inj_r_arm = u_mem.inj_r_arm + 1;
    end else begin
      $fatal(1, "error: +error_on=%s is not left, right or write", channel);
    end
    clocks(2);
  endtask

  // The first job fails and the three behind it run DONE. With
  // +abort_in_drain an abort lands while the failed job drains, so the
  // job keeps BUS_ERROR and the three are dropped.
  task automatic test_error_queued();
    string           channel;
    string           resp_name;
    string           what;
    logic [1:0]      resp;
    int unsigned     nth;
    bit              abort_in_drain;
    job_t            failing;
    longint unsigned first_push;
    longint unsigned completion;
    longint unsigned abort_cycle;
    int unsigned     started;
    int unsigned     ended;
    if (jobs.size() != SgmQueueDepth) $fatal(1, "error queued: the case needs %0d jobs", SgmQueueDepth);
    if (!$value$plusargs("error_on=%s", channel)) $fatal(1, "error queued: +error_on is missing");
    if (!$value$plusargs("error_resp=%s", resp_name)) $fatal(1, "error queued: +error_resp is missing");
    if (!$value$plusargs("error_nth=%d", nth)) $fatal(1, "error queued: +error_nth is missing");
    if (resp_name == "slverr") resp = RespSlverr;
    else if (resp_name == "decerr") resp = RespDecerr;
    else $fatal(1, "error queued: +error_resp=%s is not slverr or decerr", resp_name);
    abort_in_drain = $test$plusargs("abort_in_drain");
    what           = $sformatf("%s on %s", resp_name, channel);
    failing        = jobs[0];

    u_mem.win_clear();
    foreach (jobs[i]) begin
      add_windows(jobs[i]);
      poison_map(jobs[i]);
    end
    arm_error(failing, channel, resp, nth);
    release_quiet = 1'b1;
    bus_log_clear();

    foreach (jobs[i]) begin
      write_staging(jobs[i]);
      push();
      if (i == 0) first_push = push_cycle;
    end
    expect_status(1'b1, jobs.size() - 1, 0, {what, ", after the pushes"});

    if (abort_in_drain) begin
      while (error_cycle == 0) @(posedge clk);
      while (u_mem.cycle < error_cycle + u_mem.quiet_slack) @(posedge clk);
      reg_write(RegCtrl, CtrlAbort);
      abort_cycle = ctrl_access_cycle;
      wait_records(1);
      clocks(500);
      expect_status(1'b0, 0, 1, {what, ", after the abort in the drain"});
    end else begin
      wait_records(jobs.size());
    end
    jobs_open = 1'b0;

    // Failing job
    if (!injected) $fatal(1, "%s: the error response was never given", what);
    if (error_cycle != injected_cycle || error_addr != injected_addr) begin
      $fatal(1, "%s: the bus log saw the error at 0x%09h in cycle %0d, the memory model at 0x%09h in %0d",
             what, error_addr, error_cycle, injected_addr, injected_cycle);
    end
    $display("%s: error response at 0x%09h in cycle %0d with %0d other bursts outstanding", what, error_addr,
             error_cycle, error_others);
    if (error_others == 0) $fatal(1, "%s: no other burst was outstanding, so the drain is not tested", what);
    expect_record(failing.tag, ResBusError, 32'(injected_addr), {what, ", failing job"});
    completion = first_push + cpl_cycles;
    if (error_cycle >= completion) $fatal(1, "%s: the record came before the error response", what);

    // Drain of the failing job
    started = 0;
    ended   = 0;
    foreach (burst_starts[i]) if (burst_starts[i].job == 0) started++;
    foreach (burst_ends[i]) begin
      if (burst_ends[i].job != 0) continue;
      ended++;
      if (burst_ends[i].cycle > completion) begin
        $fatal(1, "%s: a burst at 0x%09h of the failing job ended in cycle %0d, after the record in %0d",
               what, burst_ends[i].addr, burst_ends[i].cycle, completion);
      end
    end
    if (started != ended) begin
      $fatal(1, "%s: %0d bursts of the failing job started and %0d ended", what, started, ended);
    end
    expect_quiet(error_cycle, completion, what);
    if (starts_between(error_cycle + u_mem.quiet_slack, '1, 0) != 0) begin
      $fatal(1, "%s: the failing job started bursts after its failure", what);
    end
    for (int k = 1; k < jobs.size(); k++) begin
      if (starts_between(0, completion, k) != 0) begin
        $fatal(1, "%s: job %0d started a burst before the failing job's record in cycle %0d", what, k,
               completion);
      end
    end

    if (abort_in_drain) begin
      if (abort_cycle <= error_cycle || abort_cycle >= completion) begin
        $fatal(1, "%s: the abort in cycle %0d missed the drain from cycle %0d to %0d", what, abort_cycle,
               error_cycle, completion);
      end
      expect_empty_fifo({what, ", abort in the drain"});
      for (int k = 1; k < jobs.size(); k++) begin
        if (starts_between(0, '1, k) != 0) $fatal(1, "%s: job %0d ran after the abort in the drain", what, k);
      end
      clear_irq(32'h2, what);
      expect_idle_bus(what);
      release_quiet = 1'b0;
      run_job(1, {what, ", job after the abort in the drain"});
    end else begin
      for (int k = 1; k < jobs.size(); k++) begin
        expect_record(jobs[k].tag, ResDone, 32'h0, $sformatf("%s, queued job %0d", what, k));
        if (longint'(cpl_cycles) < step_cycles(jobs[k])) begin
          $fatal(1, "%s: CPL_CYCLES %0d of job %0d is below its %0d step clocks", what, cpl_cycles, k,
                 step_cycles(jobs[k]));
        end
      end
      expect_status(1'b0, 0, 0, {what, ", at the end"});
      clear_irq(32'h3, what);
      expect_idle_bus(what);
      for (int k = 1; k < jobs.size(); k++) begin
        check_job_traffic(k, $sformatf("%s, queued job %0d", what, k));
        compare_map(jobs[k], $sformatf("%s, queued job %0d", what, k));
      end
    end
    release_quiet = 1'b0;
    check_stray_words(what);
  endtask

  // ===========================================================================
  // Tests: abort
  // ===========================================================================

  // Bus events that place an abort: the first read of the left frame, the
  // first write burst of the odd map row of the middle row pair (the pair is
  // then about W/3 pixels in at W = 480), the first write burst of the last
  // map row, or the read of the last right frame row.
  function automatic void watch_point(job_t job, string point);
    longint unsigned row;
    case (point)
      "first_read": watch_bursts(1'b0, job.left_base, job.left_base + job.left_stride * job.height);
      "mid_pair": begin
        row = 2 * (job.height / 4) + 1;
        watch_bursts(1'b1, job.out_base + row * job.out_stride, job.out_base + (row + 1) * job.out_stride);
      end
      "last_row": begin
        row = job.height - 1;
        watch_bursts(1'b1, job.out_base + row * job.out_stride, job.out_base + (row + 1) * job.out_stride);
      end
      "reads_done": begin
        row = job.height - 1;
        watch_bursts(1'b0, job.right_base + row * job.right_stride,
                     job.right_base + (row + 1) * job.right_stride);
      end
      default: $fatal(1, "abort: +abort_point=%s is not first_read, mid_pair, last_row or reads_done", point);
    endcase
  endfunction

  // An abort at a chosen point of the job, with +queued=N jobs behind it and
  // with +second_abort another abort during the drain. The last job of the
  // case then runs alone.
  task automatic test_abort_point();
    job_t            job;
    string           point;
    string           what;
    int unsigned     queued;
    bit              second;
    longint unsigned first_push;
    longint unsigned abort_cycle;
    longint unsigned second_cycle;
    longint unsigned completion;
    longint unsigned handshakes;
    job = jobs[0];
    if (!$value$plusargs("abort_point=%s", point)) $fatal(1, "abort: +abort_point is missing");
    if (!$value$plusargs("queued=%d", queued)) queued = 0;
    if (queued > SgmQueueDepth) $fatal(1, "abort: +queued=%0d is past the queue depth", queued);
    if (poll_mode) $fatal(1, "abort: the test finds the record by irq_o and cannot poll");
    second = $test$plusargs("second_abort");
    what   = $sformatf("abort at %s with %0d queued", point, queued);

    u_mem.win_clear();
    add_windows(job);
    poison_map(job);
    bus_log_clear();
    watch_point(job, point);
    write_staging(job);
    irq_rise_armed = 1'b1;
    push();
    first_push = push_cycle;
    for (int k = 1; k <= int'(queued); k++) begin
      reg_write(RegTag, 32'(job.tag + k));
      push();
    end
    expect_status(1'b1, queued, 0, {what, ", before the abort"});
    while (watch_on) begin
      @(posedge clk);
      if (!irq_rise_armed) $fatal(1, "%s: the job ended before the abort point", what);
    end
    $display("%s: abort point reached in cycle %0d", what, watch_cycle);

    reg_write(RegCtrl, CtrlAbort);
    abort_cycle = ctrl_access_cycle;
    u_mem.quiet_from_ext = abort_cycle + u_mem.quiet_slack;
    if (second) begin
      reg_write(RegCtrl, CtrlAbort);
      second_cycle = ctrl_access_cycle;
    end
    reg_expect(RegStatus, 32'h0, 32'h1c, {what, ", queue after the abort"});
    wait_record();
    expect_idle_bus(what);
    expect_record(job.tag, ResAborted, 32'h0, what);
    expect_empty_fifo(what);
    jobs_open  = 1'b0;
    completion = first_push + cpl_cycles;
    if (abort_cycle >= completion) begin
      $fatal(1, "%s: the abort in cycle %0d came after the job ended", what, abort_cycle);
    end
    if (second && second_cycle >= completion) begin
      $fatal(1, "%s: the second abort in cycle %0d came after the drain", what, second_cycle);
    end
    $display("%s: abort in cycle %0d%s, completion cycle %0d", what, abort_cycle,
             second ? $sformatf(" and %0d", second_cycle) : "", completion);
    check_irq_delay(completion, what);
    clear_irq(32'h4, what);

    handshakes = u_mem.handshakes;
    clocks(500);
    if (u_mem.handshakes != handshakes) $fatal(1, "%s: a dropped job ran after the abort", what);
    expect_status(1'b0, 0, 0, {what, ", at the end"});
    u_mem.quiet_from_ext = 0;

    run_job(jobs.size() - 1, {what, ", job after the abort"});
    check_stray_words(what);
  endtask

  // Cycles from the call to the access cycle of a write, with the one wait
  // state of the port and the BFM driving at the falling edge
  localparam int unsigned ApbLead = 3;

  task automatic ctrl_write_in_cycle(logic [31:0] data, longint unsigned cycle, string what);
    if (u_mem.cycle + ApbLead > cycle) $fatal(1, "%s: cycle %0d has passed for the CTRL write", what, cycle);
    while (u_mem.cycle + ApbLead < cycle) @(posedge clk);
    reg_write(RegCtrl, data);
    if (ctrl_access_cycle != cycle) begin
      $fatal(1, "%s: the CTRL write acted in cycle %0d, not in cycle %0d", what, ctrl_access_cycle, cycle);
    end
  endtask

  task automatic push_pair(job_t first, job_t second, output longint unsigned first_push);
    write_staging(first);
    push();
    first_push = push_cycle;
    write_staging(second);
    push();
  endtask

  // An abort one cycle before, in and one cycle after the completion cycle
  // of a job with a second job queued. A reference run gives the
  // completion cycle, and each replay must take exactly as long.
  task automatic test_abort_edge();
    job_t            first;
    job_t            second;
    string           what;
    int              offsets[3] = '{-1, 0, 1};
    longint unsigned reference;
    longint unsigned first_push;
    longint unsigned target;
    if (jobs.size() != 2) $fatal(1, "abort edge: the case needs two jobs");
    first  = jobs[0];
    second = jobs[1];
    u_mem.win_clear();
    add_windows(first);
    add_windows(second);

    // Reference run
    poison_map(first);
    poison_map(second);
    push_pair(first, second, first_push);
    wait_records(2);
    jobs_open = 1'b0;
    expect_record(first.tag, ResDone, 32'h0, "abort edge, reference first job");
    reference = cpl_cycles;
    expect_record(second.tag, ResDone, 32'h0, "abort edge, reference second job");
    clear_irq(32'h1, "abort edge, reference");
    compare_map(first, "abort edge, reference first job");
    compare_map(second, "abort edge, reference second job");

    foreach (offsets[k]) begin
      what = $sformatf("abort edge, offset %0d from the completion cycle", offsets[k]);
      poison_map(first);
      poison_map(second);
      bus_log_clear();
      push_pair(first, second, first_push);
      target = first_push + reference + longint'(offsets[k]);
      ctrl_write_in_cycle(CtrlAbort, target, what);
      u_mem.quiet_from_ext = target + u_mem.quiet_slack;
      wait_records(offsets[k] > 0 ? 2 : 1);
      clocks(300);
      jobs_open = 1'b0;
      expect_status(1'b0, 0, offsets[k] > 0 ? 2 : 1, what);
      expect_idle_bus(what);
      if (offsets[k] < 0) begin
        expect_record(first.tag, ResAborted, 32'h0, what);
      end else begin
        expect_record(first.tag, ResDone, 32'h0, what);
        if (cpl_cycles != reference) begin
          $fatal(1, "%s: the job took %0d cycles, %0d in the reference run", what, cpl_cycles, reference);
        end
        compare_map(first, what);
      end
      if (offsets[k] > 0) expect_record(second.tag, ResAborted, 32'h0, {what, ", second job"});
      else if (starts_between(0, '1, 1) != 0) $fatal(1, "%s: the dropped second job made bursts", what);
      expect_empty_fifo(what);
      clear_irq(offsets[k] < 0 ? 32'h4 : offsets[k] == 0 ? 32'h1 : 32'h5, what);
      u_mem.quiet_from_ext = 0;
    end

    run_job(1, "abort edge, job after the aborts");
    check_stray_words("abort edge");
  endtask

  // An abort in each cycle from the third to the twelfth after the start of
  // a job on an idle engine, which spans the field checks, the issue of the
  // four channel commands and the datapath start. Each run ends ABORTED with
  // its record at most seven cycles after the later of the abort and the
  // last R beat or B handshake, and the second job then runs to its end.
  // The bound checkers stay on throughout.
  localparam int unsigned IssueFirst = 3;
  localparam int unsigned IssueLast = 12;

  task automatic test_abort_issue();
    job_t            job;
    string           what;
    longint unsigned start;
    longint unsigned target;
    longint unsigned completion;
    longint unsigned last_end;
    longint unsigned bound;
    int unsigned     with_traffic;
    if (jobs.size() != 2) $fatal(1, "abort at issue: the case needs two jobs");
    if (poll_mode) $fatal(1, "abort at issue: the test finds the record by irq_o and cannot poll");
    job = jobs[0];
    u_mem.win_clear();
    add_windows(job);
    write_staging(job);
    with_traffic = 0;
    for (int unsigned k = IssueFirst; k <= IssueLast; k++) begin
      what = $sformatf("abort in start cycle + %0d", k);
      poison_map(job);
      bus_log_clear();
      irq_rise_armed = 1'b1;
      push();
      start  = push_cycle + 1;
      target = start + k;
      ctrl_write_in_cycle(CtrlAbort, target, what);
      u_mem.quiet_from_ext = target + u_mem.quiet_slack;
      wait_record();
      expect_idle_bus(what);
      expect_status(1'b0, 0, 1, what);
      expect_record(job.tag, ResAborted, 32'h0, what);
      expect_empty_fifo(what);
      jobs_open  = 1'b0;
      completion = push_cycle + cpl_cycles;
      if (target >= completion) $fatal(1, "%s: the job ended in cycle %0d, before the abort", what, completion);
      last_end = 0;
      foreach (burst_ends[i]) if (burst_ends[i].cycle > last_end) last_end = burst_ends[i].cycle;
      if (burst_starts.size() != 0) with_traffic++;
      bound = (last_end > target ? last_end : target) + 7;
      if (completion > bound) begin
        $fatal(1, "%s: record in cycle %0d, last R beat or B handshake in cycle %0d, bound %0d", what,
               completion, last_end, bound);
      end
      $display("%s: %0d bursts, last end in cycle %0d, abort in cycle %0d, completion cycle %0d", what,
               burst_starts.size(), last_end, target, completion);
      check_irq_delay(completion, what);
      clear_irq(32'h4, what);
      u_mem.quiet_from_ext = 0;
    end
    if (with_traffic == 0 || with_traffic == IssueLast - IssueFirst + 1) begin
      $fatal(1, "abort at issue: %0d of %0d runs made bursts, the sweep must span the first burst",
             with_traffic, IssueLast - IssueFirst + 1);
    end

    run_job(1, "abort at issue, job after the aborts");
    check_stray_words("abort at issue");
  endtask

  // Fill the completion FIFO with runs of one job, then queue more behind it
  task automatic fill_records(job_t job, int unsigned first_tag, int unsigned queued, string what);
    write_staging(job);
    for (int k = 0; k < int'(SgmCplDepth); k++) begin
      reg_write(RegTag, 32'(first_tag + k));
      push();
    end
    wait_records(SgmCplDepth);
    for (int k = 0; k < int'(queued); k++) begin
      reg_write(RegTag, 32'(first_tag + SgmCplDepth + k));
      push();
    end
    clocks(50);
    expect_status(1'b0, queued, SgmCplDepth, what);
  endtask

  task automatic pop_done_records(int unsigned first_tag, string what);
    for (int k = 0; k < int'(SgmCplDepth); k++) begin
      expect_record(first_tag + k, ResDone, 32'h0, $sformatf("%s, record %0d", what, k));
    end
  endtask

  // An abort while no job is active empties the queue and writes no
  // record. Jobs wait in the queue of an idle engine only behind a full
  // completion FIFO.
  task automatic test_abort_idle();
    job_t            job;
    longint unsigned handshakes;
    int unsigned     tag;
    job = jobs[0];
    u_mem.win_clear();
    foreach (jobs[i]) add_windows(jobs[i]);
    poison_map(job);

    // Empty queue
    handshakes = u_mem.handshakes;
    reg_write(RegCtrl, CtrlAbort);
    clocks(50);
    expect_status(1'b0, 0, 0, "abort while idle, empty queue");
    expect_empty_fifo("abort while idle, empty queue");
    reg_expect(RegIrqStatus, 32'h0, 32'h7, "abort while idle, empty queue");
    if (irq !== 1'b0) $fatal(1, "abort while idle: irq_o is %b", irq);
    if (u_mem.handshakes != handshakes) $fatal(1, "abort while idle: bus traffic without a job");

    // Two jobs queued
    tag = 16'h0a00;
    fill_records(job, tag, 2, "abort while idle, two queued");
    reg_write(RegCtrl, CtrlAbort);
    expect_status(1'b0, 0, SgmCplDepth, "abort while idle, after the abort");
    reg_expect(RegIrqStatus, 32'h1, 32'h7, "abort while idle, after the abort");
    pop_done_records(tag, "abort while idle");
    jobs_open  = 1'b0;
    handshakes = u_mem.handshakes;
    clocks(300);
    if (u_mem.handshakes != handshakes) $fatal(1, "abort while idle: a dropped job ran after the pops");
    expect_status(1'b0, 0, 0, "abort while idle, after the pops");
    clear_irq(32'h1, "abort while idle");

    // PUSH and ABORT in one write to an idle engine
    tag = 16'h0b00;
    fill_records(job, tag, 1, "abort and push while idle");
    poison_map(job);
    reg_write(RegTag, 32'(tag + 16'h80));
    reg_write(RegCtrl, CtrlAbort | CtrlPush);
    expect_status(1'b0, 1, SgmCplDepth, "abort and push while idle, after the write");
    pop_done_records(tag, "abort and push while idle");
    wait_records(1);
    expect_record(tag + 16'h80, ResDone, 32'h0, "abort and push while idle, pushed job");
    expect_empty_fifo("abort and push while idle");
    jobs_open = 1'b0;
    expect_status(1'b0, 0, 0, "abort and push while idle, at the end");
    clear_irq(32'h1, "abort and push while idle");
    expect_idle_bus("abort and push while idle");
    compare_map(job, "abort and push while idle, pushed job");

    run_job(jobs.size() - 1, "abort while idle, job after the aborts");
    check_stray_words("abort while idle");
  endtask

  // ===========================================================================
  // Tests: staging writes during jobs
  // ===========================================================================

  function automatic logic [31:0] staging_mask(logic [11:0] addr);
    return addr == RegMatch ? MatchMask : addr == RegTag ? TagMask : '1;
  endfunction

  // Every staging register gets a full write and a write with two strobes
  // low, and reads back the merged value
  task automatic scribble_staging(string round);
    logic [31:0] value;
    logic [31:0] merged;
    for (logic [11:0] addr = RegLeftBase; addr <= RegTag; addr += 4) begin
      value = name_hash($sformatf("%s:%0h:full", round, addr));
      reg_write(addr, value);
      merged = value;
      value  = name_hash($sformatf("%s:%0h:part", round, addr));
      u_apb.apb_write(addr, value, 4'b1010, ExpectOkay);
      merged = {value[31:24], merged[23:16], value[15:8], merged[7:0]};
      reg_expect(addr, merged & staging_mask(addr), '1, {"staging scribble ", round});
    end
  endtask

  // The first job runs while every staging register is scribbled on, the
  // second job's descriptor is written and pushed, and the registers are
  // scribbled on again while the second waits and while it runs
  task automatic test_staging_rewrite();
    job_t            first;
    job_t            second;
    longint unsigned handshakes;
    if (jobs.size() != 2) $fatal(1, "staging: the case needs two jobs");
    first  = jobs[0];
    second = jobs[1];
    u_mem.win_clear();
    add_windows(first);
    add_windows(second);
    poison_map(first);
    poison_map(second);
    bus_log_clear();

    handshakes = u_mem.handshakes;
    write_staging(first);
    push();
    while (u_mem.handshakes == handshakes) @(posedge clk);
    scribble_staging("first job");
    expect_status(1'b1, 0, 0, "staging, first job running");
    write_staging(second);
    expect_staging(second, "staging, second descriptor");
    push();
    scribble_staging("second job queued");
    expect_status(1'b1, 1, 0, "staging, second job queued");
    wait_records(1);
    scribble_staging("second job running");
    expect_status(1'b1, 0, 1, "staging, second job running");
    wait_records(2);
    jobs_open = 1'b0;

    expect_record(first.tag, ResDone, 32'h0, "staging, first job");
    expect_record(second.tag, ResDone, 32'h0, "staging, second job");
    expect_status(1'b0, 0, 0, "staging, at the end");
    clear_irq(32'h1, "staging");
    expect_idle_bus("staging");
    check_job_traffic(0, "staging, first job");
    check_job_traffic(1, "staging, second job");
    compare_map(first, "staging, first job");
    compare_map(second, "staging, second job");
    check_stray_words("staging");
  endtask

  // ===========================================================================
  // Tests: reset during traffic
  // ===========================================================================

  longint unsigned reset_end_cycle = 0;
  longint unsigned apb_setup_cycle = 0;
  longint unsigned apb_ready_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_end_cycle = u_mem.cycle + 1;
    else if (psel && !penable) apb_setup_cycle = u_mem.cycle;
    else if (psel && penable && pready) apb_ready_cycle = u_mem.cycle;
  end

  // Reset lands in the first access cycle of a read, so PREADY must stay
  // low while PSEL and PENABLE are high
  task automatic reset_in_access(int cycles, string what);
    logic [31:0] data;
    u_apb.allow_abort = 1'b1;
    fork
      u_apb.apb_read(RegStatus, data, ExpectOkay);
      begin
        clocks(1);
        rst_n <= 1'b0;
        jobs_open = 1'b0;
      end
    join
    u_apb.allow_abort = 1'b0;
    if (!u_apb.last_aborted) $fatal(1, "%s: the read in the reset completed", what);
    clocks(cycles - 1);
    rst_n <= 1'b1;
  endtask

  task automatic expect_reset_values(string what);
    logic [31:0] data;
    reg_read(RegId, data);
    if (apb_setup_cycle != reset_end_cycle) begin
      $fatal(1, "%s: the first read started in cycle %0d, reset ended in cycle %0d", what, apb_setup_cycle,
             reset_end_cycle);
    end
    if (apb_ready_cycle != reset_end_cycle + 2 || u_apb.last_waits != 1) begin
      $fatal(1, "%s: the first read had PREADY in cycle %0d after %0d wait states, expected cycle %0d and one",
             what, apb_ready_cycle, u_apb.last_waits, reset_end_cycle + 2);
    end
    if (data !== SgmIdValue) $fatal(1, "%s: ID reads 0x%08h in the first access after reset", what, data);
    reg_expect(RegConfig, 32'(MAX_WIDTH) << 16 | 32'(MAX_DISP), 32'h07ff_00ff, what);
    reg_expect(RegCtrl, 32'h0, '1, what);
    reg_expect(RegStatus, 32'h0, 32'hfd, what);
    reg_expect(RegSticky, 32'h0, 32'h1, what);
    reg_expect(RegIrqStatus, 32'h0, 32'h7, what);
    reg_expect(RegIrqEnable, 32'h0, 32'h7, what);
    expect_empty_fifo(what);
    for (logic [11:0] addr = RegLeftBase; addr <= RegTag; addr += 4) reg_expect(addr, 32'h0, '1, what);
    if (irq !== 1'b0) $fatal(1, "%s: irq_o is %b after reset", what, irq);
  endtask

  localparam int unsigned ResetCycles = 5;

  // Reset while the frames are read (+reset_when=reads) or while write
  // bursts are outstanding (+reset_when=writes), with a record, an
  // interrupt cause, a full queue and the sticky flag to clear
  task automatic test_reset_traffic();
    job_t            job;
    job_t            broken;
    string           when;
    string           what;
    longint unsigned write_bursts;
    longint unsigned valid_cycles;
    longint unsigned checked;
    job = jobs[0];
    if (!$value$plusargs("reset_when=%s", when)) $fatal(1, "reset: +reset_when is missing");
    if (when != "reads" && when != "writes") $fatal(1, "reset: +reset_when=%s is not reads or writes", when);
    what = {"reset during ", when};
    u_mem.win_clear();
    add_windows(job);
    poison_map(job);

    broken     = break_rule(job, "p1_zero");
    broken.tag = 16'h0e01;
    write_staging(broken);
    push();
    wait_records(1);
    write_bursts = u_mem.wr_bursts;
    write_staging(job);
    push();
    for (int k = 1; k <= int'(SgmQueueDepth); k++) begin
      reg_write(RegTag, 32'(job.tag + k));
      push();
    end
    push(ExpectError);
    expect_status(1'b1, SgmQueueDepth, 1, {what, ", before the reset"});
    reg_expect(RegSticky, 32'h1, 32'h1, {what, ", before the reset"});
    reg_expect(RegIrqStatus, 32'h2, 32'h7, {what, ", before the reset"});

    if (when == "reads") begin
      while (u_mem.outstanding_reads() < 2) @(posedge clk);
      if (u_mem.wr_bursts != write_bursts) begin
        $fatal(1, "%s: the job wrote before two reads were outstanding", what);
      end
    end else begin
      while (u_mem.outstanding_writes() < 2) @(posedge clk);
    end
    $display("%s: %0d reads, %0d writes and %0d W beats outstanding in cycle %0d", what,
             u_mem.outstanding_reads(), u_mem.outstanding_writes(), u_mem.pending_wbeats(), u_mem.cycle);
    checked = reset_cycles;
    reset_in_access(ResetCycles, what);
    expect_reset_values({what, ", after the reset"});
    if (reset_cycles - checked != ResetCycles) begin
      $fatal(1, "%s: %0d reset cycles checked, %0d driven", what, reset_cycles - checked, ResetCycles);
    end

    valid_cycles = u_mem.valid_cycles;
    clocks(200);
    if (u_mem.valid_cycles != valid_cycles) $fatal(1, "%s: bus traffic after the reset without a job", what);
    if (!poll_mode) reg_write(RegIrqEnable, 32'h7);
    run_job(jobs.size() - 1, {what, ", job after the reset"});
    check_stray_words(what);
  endtask

  // ===========================================================================
  // Tests: one-cycle resets during jobs
  // ===========================================================================

  localparam int unsigned ResetPoints = 12;
  localparam int unsigned StartSpan   = 8;
  localparam int unsigned EarliestApb = 6;

  localparam int ApbIdle        = 0;
  localparam int ApbSetup       = 1;
  localparam int ApbFirstAccess = 2;
  localparam int ApbLastAccess  = 3;

  localparam int BusIdle   = 0;
  localparam int BusReads  = 1;
  localparam int BusWrites = 2;
  localparam int BusBoth   = 3;

  bit              timeline_on   = 1'b0;
  int              bus_kinds[longint unsigned];
  longint unsigned last_aw_cycle = 0;
  longint unsigned reset_valids  = 0;

  function automatic int bus_kind();
    bit reads;
    bit writes;
    reads  = u_mem.outstanding_reads() != 0;
    writes = u_mem.outstanding_writes() != 0 || u_mem.pending_wbeats() != 0;
    return reads && writes ? BusBoth : reads ? BusReads : writes ? BusWrites : BusIdle;
  endfunction

  // The memory model updates its queues at the rising edge, so the bus of a
  // cycle is taken in its second half
  always @(negedge clk) begin
    if (timeline_on && rst_n) bus_kinds[u_mem.cycle] = bus_kind();
  end

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) last_aw_cycle = u_mem.cycle;
  end

  function automatic longint unsigned draw(inout logic [31:0] state, input longint unsigned low,
                                           input longint unsigned high);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return low + longint'(state) % (high - low + 1);
  endfunction

  // One offset from each of `parts` equal runs of a sorted list
  function automatic longint unsigned draw_from(inout logic [31:0] state, input longint unsigned list[$],
                                                input int unsigned part, input int unsigned parts);
    longint unsigned first;
    longint unsigned last;
    first = longint'(list.size()) * part / parts;
    last  = longint'(list.size()) * (part + 1) / parts - 1;
    return list[draw(state, first, last)];
  endfunction

  function automatic string bus_name(int kind);
    case (kind)
      BusReads:  return "only reads";
      BusWrites: return "only writes";
      BusBoth:   return "reads and writes";
      default:   return "nothing";
    endcase
  endfunction

  function automatic string apb_name(int phase, bit write);
    string access;
    access = write ? "TAG write" : "STATUS read";
    case (phase)
      ApbSetup:       return {"in the setup cycle of a ", access};
      ApbFirstAccess: return {"in the first access cycle of a ", access};
      ApbLastAccess:  return {"in the second access cycle of a ", access};
      default:        return "with the APB idle";
    endcase
  endfunction

  // rst_ni is low for the given cycle alone. The bus is taken one step
  // into that cycle, after the memory model has updated its queues.
  task automatic reset_in_cycle(longint unsigned cycle, output int kind);
    if (u_mem.cycle + 1 > cycle) $fatal(1, "reset: cycle %0d has passed", cycle);
    while (u_mem.cycle + 1 < cycle) @(posedge clk);
    #1;
    kind = bus_kind();
    rst_n <= 1'b0;
    jobs_open = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    reset_valids = u_mem.valid_cycles;
  endtask

  // An access whose given phase falls in the reset cycle ends without a
  // response, so a TAG write in it must leave TAG at zero
  task automatic access_into_reset(longint unsigned cycle, int phase, bit write, string what);
    logic [31:0]     data;
    longint unsigned setup;
    setup = cycle - longint'(phase - ApbSetup);
    if (u_mem.cycle + 1 > setup) $fatal(1, "%s: cycle %0d has passed for the APB setup", what, setup);
    while (u_mem.cycle + 1 < setup) @(posedge clk);
    u_apb.allow_abort = 1'b1;
    if (write) u_apb.apb_write(RegTag, 32'h0000_a5a5, 4'hf, ExpectOkay);
    else u_apb.apb_read(RegStatus, data, ExpectOkay);
    u_apb.allow_abort = 1'b0;
    if (!u_apb.last_aborted) $fatal(1, "%s: the access completed across the reset", what);
  endtask

  // The push is forked, so that the reset can land in the job's start cycle
  task automatic push_and_reset(job_t job, longint unsigned offset, int phase, bit write, string what,
                                output int kind);
    longint unsigned expected_push;
    longint unsigned cycle;
    write_staging(job);
    expected_push = u_mem.cycle + ApbLead;
    cycle         = expected_push + offset;
    $display("%s: push in cycle %0d, reset in cycle %0d", what, expected_push, cycle);
    fork
      push();
      reset_in_cycle(cycle, kind);
      if (phase != ApbIdle) access_into_reset(cycle, phase, write, what);
    join
    jobs_open = 1'b0;
    if (push_cycle != expected_push) begin
      $fatal(1, "%s: the push acted in cycle %0d, not in cycle %0d", what, push_cycle, expected_push);
    end
  endtask

  task automatic check_after_reset(string what);
    expect_reset_values(what);
    if (u_mem.valid_cycles != reset_valids) $fatal(1, "%s: bus traffic after the reset without a job", what);
  endtask

  // A reference run after a one-cycle reset records what is outstanding in
  // each cycle of the job. Later runs repeat its timing, because the memory
  // model reseeds in reset and the same accesses follow every reset. The
  // resets are drawn from +reset_seed: one in the first eight cycles after
  // the push, three each from the cycles with only reads, with reads and
  // writes and with only writes outstanding, one while the writes after the
  // last AW handshake wait for B, and one from two cycles before to one
  // cycle after the completion cycle.
  task automatic test_reset_one_cycle();
    job_t            job;
    string           seed_name;
    string           what;
    logic [31:0]     state;
    longint unsigned length;
    longint unsigned last_aw;
    longint unsigned by_kind[4][$];
    longint unsigned draining[$];
    longint unsigned offsets[ResetPoints];
    int              planned[ResetPoints];
    int              phase;
    bit              write;
    int              kind;
    int unsigned     seen[4];
    int unsigned     repeated;
    job = jobs[0];
    if (!$value$plusargs("reset_seed=%s", seed_name)) $fatal(1, "reset: +reset_seed is missing");
    state = name_hash(seed_name);
    if (state == 0) state = 32'h1;
    foreach (seen[i]) seen[i] = 0;
    repeated = 0;
    u_mem.win_clear();
    foreach (jobs[i]) add_windows(jobs[i]);

    // Reference run
    reset_in_cycle(u_mem.cycle + 1, kind);
    check_after_reset("one-cycle reset, before the reference run");
    poison_map(job);
    write_staging(job);
    bus_kinds.delete();
    timeline_on = 1'b1;
    push();
    wait_records(1);
    timeline_on = 1'b0;
    expect_record(job.tag, ResDone, 32'h0, "one-cycle reset, reference run");
    jobs_open = 1'b0;
    compare_map(job, "one-cycle reset, reference run");
    length  = cpl_cycles;
    last_aw = last_aw_cycle - push_cycle;
    for (longint unsigned offset = 1; offset <= length; offset++) begin
      if (!bus_kinds.exists(push_cycle + offset)) $fatal(1, "one-cycle reset: cycle +%0d not recorded", offset);
      by_kind[bus_kinds[push_cycle+offset]].push_back(offset);
      if (offset > last_aw && bus_kinds[push_cycle+offset] == BusWrites) draining.push_back(offset);
    end
    $display("one-cycle reset: reference job of %0d cycles, last AW at +%0d, %0d cycles with only reads, %0d %s",
             length, last_aw, by_kind[BusReads].size(), by_kind[BusBoth].size(),
             $sformatf("with both and %0d with only writes outstanding", by_kind[BusWrites].size()));
    if (by_kind[BusReads].size() < 3 || by_kind[BusBoth].size() < 3 || by_kind[BusWrites].size() < 3) begin
      $fatal(1, "one-cycle reset: the reference run has too few cycles of some kind of bus traffic");
    end
    if (draining.size() == 0) $fatal(1, "one-cycle reset: no write is outstanding after the last AW");

    // Reset points
    offsets[0] = draw(state, 1, StartSpan);
    for (int unsigned i = 0; i < 3; i++) begin
      offsets[1 + i] = draw_from(state, by_kind[BusReads], i, 3);
      offsets[4 + i] = draw_from(state, by_kind[BusBoth], i, 3);
      offsets[7 + i] = draw_from(state, by_kind[BusWrites], i, 3);
    end
    offsets[10] = draw_from(state, draining, 0, 1);
    offsets[11] = draw(state, length - 2, length + 1);
    foreach (offsets[i]) planned[i] = offsets[i] <= length ? bus_kinds[push_cycle+offsets[i]] : BusIdle;

    // Resets
    reset_in_cycle(u_mem.cycle + 1, kind);
    foreach (offsets[i]) begin
      phase = offsets[i] < EarliestApb ? ApbIdle : i % 4;
      write = (i / 4) % 2 == 1;
      what  = $sformatf("one-cycle reset %0d at +%0d %s", i, offsets[i], apb_name(phase, write));
      check_after_reset(i == 0 ? "after the reset that follows the reference run" :
                                 $sformatf("after one-cycle reset %0d", i - 1));
      push_and_reset(job, offsets[i], phase, write, what, kind);
      seen[kind]++;
      if (kind == planned[i]) repeated++;
      $display("%s: %s outstanding, the reference had %s", what, bus_name(kind), bus_name(planned[i]));
    end
    check_after_reset($sformatf("after one-cycle reset %0d", ResetPoints - 1));
    $display("one-cycle reset: %0d resets with only reads, %0d with only writes, %0d with both, %0d with %s",
             seen[BusReads], seen[BusWrites], seen[BusBoth], seen[BusIdle],
             $sformatf("nothing outstanding, %0d of %0d as in the reference", repeated, ResetPoints));
    if (seen[BusReads] == 0 || seen[BusWrites] == 0 || seen[BusBoth] == 0) begin
      $fatal(1, "one-cycle reset: no reset came with only reads, only writes or both outstanding");
    end

    // Jobs after the resets
    if (!poll_mode) reg_write(RegIrqEnable, 32'h7);
    foreach (jobs[i]) run_job(i, $sformatf("one-cycle reset, job %s after the resets", jobs[i].name));
    check_stray_words("one-cycle reset");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin : main
    string test_name;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "tb: +test=<name> is missing");
    configure_bus();
    $display("tb: test %s, MAX_WIDTH %0d MAX_DISP %0d", test_name, MAX_WIDTH, MAX_DISP);
    case (test_name)
      "bus_error":       test_runs = 2;
      "abort":           test_runs = 2;
      "queue_full":      test_runs = 7;
      "abort_push":      test_runs = 2;
      "error_queued":    test_runs = 2;
      "abort_point":     test_runs = 2;
      "abort_edge":      test_runs = 5;
      "abort_issue":     test_runs = IssueLast - IssueFirst + 2;
      "abort_idle":      test_runs = 13;
      "reset_traffic":   test_runs = 2;
      "reset_one_cycle": test_runs = ResetPoints + 3;
      default:           test_runs = 1;
    endcase
    load_case();
    clocks(2);
    reset_dut(8);
    check_registers();
    if (!poll_mode) reg_write(RegIrqEnable, 32'h7);

    case (test_name)
      "case_job":        test_case_job();
      "back_to_back":    test_back_to_back();
      "bus_error":       test_bus_error();
      "abort":           test_abort();
      "invalid":         test_invalid();
      "queue_full":      test_queue_full();
      "abort_push":      test_abort_push();
      "error_queued":    test_error_queued();
      "abort_point":     test_abort_point();
      "abort_edge":      test_abort_edge();
      "abort_issue":     test_abort_issue();
      "abort_idle":      test_abort_idle();
      "staging":         test_staging_rewrite();
      "reset_traffic":   test_reset_traffic();
      "reset_one_cycle": test_reset_one_cycle();
      default:           $fatal(1, "tb: unknown test '%s'", test_name);
    endcase

    clocks(10);
    $display("TB PASS");
    $finish;
  end

endmodule
