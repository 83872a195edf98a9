// =============================================================================
// sgof_tb.sv : Sungrebe-OF top-level testbench
// =============================================================================

module sgof_tb;
  import sgof_pkg::AxiIdW;
  import sgof_pkg::AddrW;
  import sgof_pkg::AxiDataW;
  import sgof_pkg::AxiStrbW;
  import sgof_pkg::BeatBytes;
  import sgof_pkg::MaxBurst;
  import sgof_pkg::MaxRdOut;
  import sgof_pkg::MaxWrOut;
  import sgof_pkg::FillArId;
  import sgof_pkg::MaxHeight;
  import sgof_pkg::MinLevelDim;
  import sgof_pkg::MaxLevels;
  import sgof_pkg::MaxIters;
  import sgof_pkg::DefaultMaxWidth;
  import sgof_pkg::DefaultNumStages;
  import sgof_pkg::DefaultPyrLevels;
  import sgof_pkg::FillArId;
  import sgof_pkg::LineBeats;

  parameter int unsigned MAX_WIDTH  = DefaultMaxWidth;
  parameter int unsigned NUM_STAGES = DefaultNumStages;
  parameter int unsigned PYR_LEVELS = DefaultPyrLevels;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] RegId        = 12'h000;
  localparam logic [11:0] RegConfig    = 12'h004;
  localparam logic [11:0] RegCtrl      = 12'h008;
  localparam logic [11:0] RegStatus    = 12'h00c;
  localparam logic [11:0] RegSticky    = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegIrqEnable = 12'h018;
  localparam logic [11:0] RegCplInfo   = 12'h020;
  localparam logic [11:0] RegCplAddr   = 12'h024;
  localparam logic [11:0] RegCplCycles = 12'h028;
  localparam logic [11:0] RegCplPop    = 12'h02c;
  localparam logic [11:0] RegStaging   = 12'h040;

  localparam int NumStaging = 13;
  localparam int DPrevBase    = 0;
  localparam int DPrevStride  = 1;
  localparam int DNewBase     = 2;
  localparam int DNewStride   = 3;
  localparam int DPrevPyrBase = 4;
  localparam int DNewPyrBase  = 5;
  localparam int DFlowBase    = 6;
  localparam int DFlowStride  = 7;
  localparam int DWorkBase    = 8;
  localparam int DSize        = 9;
  localparam int DAlpha2      = 10;
  localparam int DIters       = 11;
  localparam int DTag         = 12;

  localparam int BaseFields[6] = '{DPrevBase, DNewBase, DPrevPyrBase, DNewPyrBase, DFlowBase, DWorkBase};

  localparam logic [31:0] IdValue   = 32'h5347_4f46;
  localparam logic [31:0] CtrlPush  = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlClear = 32'h4;

  localparam int ResDone        = 0;
  localparam int ResInvalid     = 1;
  localparam int ResBusError    = 2;
  localparam int ResWindowError = 3;
  localparam int ResAborted     = 4;

  localparam int ExpectOkay  = 0;
  localparam int ExpectError = 1;
  localparam int ExpectAny   = 2;

  localparam int          DirRead    = 1;
  localparam int          DirWrite   = 2;
  localparam logic [32:0] AddressTop = 33'h1_0000_0000;

  typedef logic [31:0] desc_t[NumStaging];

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

  sgof_top #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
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
  // Watchdog
  // ===========================================================================

  // The whole-test limit is sized from the case when no +max_cycles is given.
  // Every pass writes as it goes, so a queued or active job with no W beat
  // for stall_cycles ends the run much earlier, whether the bus is still or
  // busy with reads.
  longint unsigned max_cycles   = 200_000;
  longint unsigned stall_cycles = 50_000;
  bit              jobs_open    = 1'b0;
  longint unsigned open_cycle   = 0;

  task automatic watchdog_report();
    /* verilator no_inline_task */
    $display("watchdog: %0d read and %0d write bursts, %0d read and %0d write beats, last address handshake at cycle %0d",
             u_mem.rd_bursts, u_mem.wr_bursts, u_mem.rd_beats, u_mem.wr_beats, u_mem.last_addr_cycle);
    $display("watchdog: %0d reads, %0d writes and %0d W beats outstanding, ARVALID %0b AWVALID %0b WVALID %0b",
             u_mem.outstanding_reads(), u_mem.outstanding_writes(), u_mem.pending_wbeats(), arvalid, awvalid,
             wvalid);
  endtask

  always @(posedge clk) begin
    if (u_mem.cycle >= max_cycles) begin
      watchdog_report();
      $fatal(1, "watchdog: no verdict after %0d cycles", max_cycles);
    end
    if (jobs_open && rst_n && u_mem.cycle > open_cycle + stall_cycles &&
        u_mem.cycle > u_mem.last_write_cycle + stall_cycles) begin
      watchdog_report();
      $fatal(1, "watchdog: a job is queued or active and no W beat came for %0d cycles (cycle %0d, last bus handshake at cycle %0d)",
             stall_cycles, u_mem.cycle, u_mem.last_activity_cycle);
    end
  end

  // ===========================================================================
  // Case state
  // ===========================================================================

  string          case_dir;
  string          params[string];
  int             case_jobs;
  desc_t          desc;
  int             expect_result;
  bit             pyramid_only;
  logic [AxiDataW-1:0] expect_word[bit [28:0]];
  logic [AxiStrbW-1:0] expect_mask[bit [28:0]];
  longint unsigned expect_flow_bytes;
  longint unsigned expect_pyr_bytes;

  longint unsigned push_cycle;
  logic [31:0]     cpl_info;
  logic [31:0]     cpl_addr;
  logic [31:0]     cpl_cycles;

  // ===========================================================================
  // Geometry and buffer layout
  // ===========================================================================

  function automatic longint unsigned r16(longint unsigned n);
    return (n + 15) / 16 * 16;
  endfunction

  function automatic int unsigned desc_width(desc_t d);
    return d[DSize][15:0];
  endfunction

  function automatic int unsigned desc_height(desc_t d);
    return d[DSize][31:16];
  endfunction

  function automatic int unsigned level_dim(int unsigned dim, int unsigned level);
    int unsigned n;
    n = dim;
    for (int l = 0; l < int'(level); l++) n = (n + 1) / 2;
    return n;
  endfunction

  function automatic int unsigned level_iters(desc_t d, int unsigned level);
    return (d[DIters] >> (8 * level)) & 32'h7f;
  endfunction

  function automatic bit desc_pyramid_only(desc_t d);
    return d[DTag][16];
  endfunction

  // Pyramid levels 1 and up hold 16-bit Q8.8 samples
  localparam int unsigned SampleBytes = 2;

  function automatic int unsigned pyr_row_bytes(desc_t d, int unsigned level);
    return SampleBytes * level_dim(desc_width(d), level);
  endfunction

  function automatic longint unsigned pyr_offset(desc_t d, int unsigned level);
    longint unsigned offset;
    offset = 0;
    for (int unsigned l = 1; l < level; l++) begin
      offset += r16(pyr_row_bytes(d, l)) * level_dim(desc_height(d), l);
    end
    return offset;
  endfunction

  function automatic longint unsigned work_flow_offset(desc_t d, int unsigned level);
    longint unsigned offset;
    offset = r16(8 * desc_width(d)) * desc_height(d);
    for (int unsigned l = 1; l < level; l++) begin
      offset += r16(4 * level_dim(desc_width(d), l)) * level_dim(desc_height(d), l);
    end
    return offset;
  endfunction

  // Start, stride, rows and row bytes of the image or flow of one level
  function automatic void i1_region(desc_t d, int unsigned level, output longint unsigned start,
                                    output longint unsigned stride, output int unsigned rows,
                                    output int unsigned row_bytes);
    rows = level_dim(desc_height(d), level);
    if (level == 0) begin
      start     = d[DPrevBase];
      stride    = d[DPrevStride];
      row_bytes = desc_width(d);
    end else begin
      start     = longint'(d[DPrevPyrBase]) + pyr_offset(d, level);
      row_bytes = pyr_row_bytes(d, level);
      stride    = r16(row_bytes);
    end
  endfunction

  function automatic void new_region(desc_t d, int unsigned level, output longint unsigned start,
                                     output longint unsigned stride, output int unsigned rows,
                                     output int unsigned row_bytes);
    rows = level_dim(desc_height(d), level);
    if (level == 0) begin
      start     = d[DNewBase];
      stride    = d[DNewStride];
      row_bytes = desc_width(d);
    end else begin
      start     = longint'(d[DNewPyrBase]) + pyr_offset(d, level);
      row_bytes = pyr_row_bytes(d, level);
      stride    = r16(row_bytes);
    end
  endfunction

  function automatic void flow_region(desc_t d, int unsigned level, output longint unsigned start,
                                      output longint unsigned stride, output int unsigned rows,
                                      output int unsigned row_bytes);
    rows      = level_dim(desc_height(d), level);
    row_bytes = 4 * level_dim(desc_width(d), level);
    if (level == 0) begin
      start  = d[DFlowBase];
      stride = d[DFlowStride];
    end else begin
      start  = longint'(d[DWorkBase]) + work_flow_offset(d, level);
      stride = r16(row_bytes);
    end
  endfunction

  // The testbench's own reading of the descriptor rules
  function automatic bit desc_valid(desc_t d);
    int unsigned     w;
    int unsigned     h;
    int unsigned     scale;
    longint unsigned ends[$];
    w     = desc_width(d);
    h     = desc_height(d);
    scale = 1 << (PYR_LEVELS - 1);
    if (w > MAX_WIDTH || h > MaxHeight) return 1'b0;
    if ((w + scale - 1) / scale < MinLevelDim || (h + scale - 1) / scale < MinLevelDim) return 1'b0;
    if (d[DNewBase][3:0] != 0 || d[DNewStride][3:0] != 0 || d[DNewPyrBase][3:0] != 0) return 1'b0;
    if (d[DNewStride] < w) return 1'b0;
    ends.push_back(longint'(d[DNewBase]) + longint'(d[DNewStride]) * h);
    ends.push_back(longint'(d[DNewPyrBase]) + pyr_offset(d, PYR_LEVELS));
    if (!desc_pyramid_only(d)) begin
      for (int unsigned l = 0; l < PYR_LEVELS; l++) begin
        if (level_iters(d, l) < 1 || level_iters(d, l) > MaxIters) return 1'b0;
      end
      if (d[DPrevBase][3:0] != 0 || d[DPrevStride][3:0] != 0 || d[DPrevPyrBase][3:0] != 0 ||
          d[DFlowBase][3:0] != 0 || d[DFlowStride][3:0] != 0 || d[DWorkBase][3:0] != 0) begin
        return 1'b0;
      end
      if (d[DPrevStride] < w || longint'(d[DFlowStride]) < 4 * longint'(w)) return 1'b0;
      ends.push_back(longint'(d[DPrevBase]) + longint'(d[DPrevStride]) * h);
      ends.push_back(longint'(d[DPrevPyrBase]) + pyr_offset(d, PYR_LEVELS));
      ends.push_back(longint'(d[DFlowBase]) + longint'(d[DFlowStride]) * h);
      ends.push_back(longint'(d[DWorkBase]) + work_flow_offset(d, PYR_LEVELS));
    end
    foreach (ends[i]) if (ends[i] > longint'(AddressTop)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void add_region(string name, int unsigned dirs, int unsigned ids,
                                     longint unsigned start, longint unsigned stride,
                                     int unsigned rows, int unsigned row_bytes, int level,
                                     bit shared = 1'b0);
    u_mem.win_add(name, dirs, ids, 33'(start), 33'(stride), rows, row_bytes, level, shared);
  endfunction

  // Every stream of the job may touch only the rows of its own buffer. The
  // records of all levels start at the work base, so each region is tagged
  // with the level of the passes that read it and the bus model checks
  // records against the level of the pass in progress.
  function automatic void set_windows(desc_t d, bit keep);
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    if (!keep) u_mem.win_clear();
    u_mem.win_on = 1'b1;
    if (!desc_valid(d)) return;

    new_region(d, 0, start, stride, rows, row_bytes);
    add_region("new frame", DirRead, desc_pyramid_only(d) ? 'b001 : PYR_LEVELS > 1 ? 'b101 : 'b100, start,
               stride, rows, row_bytes, 0);
    for (int unsigned l = 1; l < PYR_LEVELS; l++) begin
      new_region(d, l, start, stride, rows, row_bytes);
      add_region($sformatf("new pyramid level %0d", l), desc_pyramid_only(d) ? DirWrite :
                 DirWrite | DirRead, 'b100, start, stride, rows, row_bytes, l);
    end
    if (desc_pyramid_only(d)) return;

    for (int unsigned l = 0; l < PYR_LEVELS; l++) begin
      i1_region(d, l, start, stride, rows, row_bytes);
      add_region($sformatf("I1 level %0d", l), DirRead, 'b001, start, stride, rows, row_bytes, l);
      flow_region(d, l, start, stride, rows, row_bytes);
      add_region($sformatf("flow level %0d", l), DirRead | DirWrite, 'b001, start, stride, rows, row_bytes,
                 l);

      // coarse flow, read by the first pass of the next finer level
      if (l > 0) begin
        add_region($sformatf("flow level %0d as coarse flow", l), DirRead, 'b010, start, stride, rows,
                   row_bytes, l - 1);
      end
      add_region($sformatf("records level %0d", l), DirRead | DirWrite, 'b010, d[DWorkBase],
                 r16(8 * level_dim(desc_width(d), l)), level_dim(desc_height(d), l),
                 8 * level_dim(desc_width(d), l), l, 1'b1);
    end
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
    int n;
    n = s.len();
    while (n > 0 && (s[n-1] == "\n" || s[n-1] == "\r" || s[n-1] == " ")) n--;
    return n == 0 ? "" : s.substr(0, n - 1);
  endfunction

  function automatic longint unsigned parse_hex(string s, string what);
    longint unsigned v;
    int              d;
    if (s.len() == 0) $fatal(1, "case: empty number in %s", what);
    v = 0;
    for (int i = 0; i < s.len(); i++) begin
      d = hex_nibble(s[i]);
      if (d < 0) $fatal(1, "case: bad hex digit in '%s' of %s", s, what);
      v = (v << 4) | longint'(d);
    end
    return v;
  endfunction

  function automatic void expect_put(logic [32:0] addr, logic [7:0] data);
    if (!expect_word.exists(addr[32:4])) begin
      expect_word[addr[32:4]] = '0;
      expect_mask[addr[32:4]] = '0;
    end
    expect_word[addr[32:4]][8*addr[3:0]+:8] = data;
    expect_mask[addr[32:4]][addr[3:0]]      = 1'b1;
  endfunction

  function automatic logic [7:0] expect_get(logic [32:0] addr);
    if (!expect_word.exists(addr[32:4]) || !expect_mask[addr[32:4]][addr[3:0]]) begin
      $fatal(1, "case: no expected byte at 0x%09h", addr);
    end
    return expect_word[addr[32:4]][8*addr[3:0]+:8];
  endfunction

  function automatic string job_suffix(int job);
    return job == 0 ? "" : $sformatf("_%0d", job);
  endfunction

  // Lines of "<address> <bytes>"; target 0 is the memory, 1 the expectation
  function automatic longint unsigned load_hex(string path, int target, bit required);
    int              fd;
    int              space;
    string           line;
    string           more;
    string           data;
    longint unsigned addr;
    longint unsigned count;
    int              hi;
    int              lo;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (required) $fatal(1, "case: cannot open %s", path);
      return 0;
    end
    while ($fgets(line, fd) != 0) begin
      // $fgets can return part of a line in large files, so join the rest
      while (line.len() > 0 && line[line.len()-1] != "\n" && $fgets(more, fd) != 0) begin
        line = {line, more};
      end
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
      space = -1;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == " ") begin
          space = i;
          break;
        end
      end
      if (space <= 0 || space == line.len() - 1) $fatal(1, "case: unparsed line '%s' in %s", line, path);
      addr = parse_hex(line.substr(0, space - 1), path);
      data = line.substr(space + 1, line.len() - 1);
      if (data.len() % 2 != 0) $fatal(1, "case: odd data length at 0x%0h in %s", addr, path);
      for (int i = 0; i < data.len() / 2; i++) begin
        hi = hex_nibble(data[2*i]);
        lo = hex_nibble(data[2*i+1]);
        if (hi < 0 || lo < 0) $fatal(1, "case: bad data at 0x%0h in %s", addr, path);
        if (target == 0) u_mem.put_byte(33'(addr + i), 8'(hi * 16 + lo));
        else expect_put(33'(addr + i), 8'(hi * 16 + lo));
        count++;
      end
    end
    $fclose(fd);
    return count;
  endfunction

  function automatic void load_params();
    int    fd;
    string line;
    string key;
    string value;
    fd = $fopen({case_dir, "/params.txt"}, "r");
    if (fd == 0) $fatal(1, "case: cannot open %s/params.txt", case_dir);
    params.delete();
    while ($fgets(line, fd) != 0) begin
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %s", key, value) != 2) $fatal(1, "case: unparsed line '%s' in params.txt", line);
      params[key] = value;
    end
    $fclose(fd);
  endfunction

  function automatic int param_int(string key);
    if (!params.exists(key)) $fatal(1, "case: params.txt has no '%s'", key);
    return params[key].atoi();
  endfunction

  function automatic desc_t load_desc(string path);
    int          fd;
    string       line;
    string       offset_text;
    string       value_text;
    int unsigned offset;
    desc_t       d;
    bit          seen[NumStaging];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "case: cannot open %s", path);
    foreach (d[i]) begin
      d[i]    = '0;
      seen[i] = 1'b0;
    end
    while ($fgets(line, fd) != 0) begin
      line = strip(line);
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %s", offset_text, value_text) != 2) begin
        $fatal(1, "case: unparsed line '%s' in %s", line, path);
      end
      offset = int'(parse_hex(offset_text, path));
      if (offset < RegStaging || offset > RegStaging + 4 * (NumStaging - 1) || offset % 4 != 0) begin
        $fatal(1, "case: offset 0x%0h outside the staging registers in %s", offset, path);
      end
      d[(offset-RegStaging)/4]    = 32'(parse_hex(value_text, path));
      seen[(offset-RegStaging)/4] = 1'b1;
    end
    $fclose(fd);
    foreach (seen[i]) if (!seen[i]) $fatal(1, "case: %s lacks staging register %0d", path, i);
    return d;
  endfunction

  // Memory preload and the first job's files
  task automatic load_case();
    /* verilator no_inline_task */
    longint unsigned preload;
    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "case: +case_dir is needed by this test");
    load_params();
    if (param_int("pyr_levels") != int'(PYR_LEVELS)) begin
      $fatal(1, "case: generated for PYR_LEVELS %0d, the build has %0d", param_int("pyr_levels"),
             PYR_LEVELS);
    end
    case_jobs = params.exists("jobs") ? param_int("jobs") : 1;
    preload = load_hex({case_dir, "/mem.hex"}, 0, 1'b1);
    $display("case: %s, %0d preload bytes, %0d jobs", case_dir, preload, case_jobs);
    size_watchdog();
    load_job(0);
  endtask

  // Cycle bound of one job: three clocks a pixel in every pass, one more in
  // each first pass for cache fills, and a fixed margin per pass. That is
  // about twice the rate of the cycle target.
  function automatic longint unsigned job_budget(desc_t d);
    longint unsigned cycles;
    longint unsigned pixels;
    int unsigned     passes;
    cycles = 0;
    if (PYR_LEVELS > 1) cycles += 3 * longint'(desc_width(d)) * desc_height(d) + 5_000;
    if (desc_pyramid_only(d) || !desc_valid(d)) return cycles + 5_000;
    for (int unsigned l = 0; l < PYR_LEVELS; l++) begin
      pixels = longint'(level_dim(desc_width(d), l)) * level_dim(desc_height(d), l);
      passes = (level_iters(d, l) + NUM_STAGES - 1) / NUM_STAGES;
      cycles += pixels + longint'(passes) * (3 * pixels + (level_dim(desc_width(d), l) + 1) *
                (NUM_STAGES + 1) + 20 * longint'(u_mem.rd_latency) + 5_000);
    end
    return cycles;
  endfunction

  int unsigned test_runs = 1;

  task automatic size_watchdog();
    /* verilator no_inline_task */
    longint unsigned budget;
    int unsigned     value;
    int unsigned     slowest;
    if ($value$plusargs("max_cycles=%d", value)) return;
    budget = 0;
    for (int job = 0; job < case_jobs; job++) begin
      budget += job_budget(load_desc({case_dir, "/desc", job_suffix(job), ".txt"}));
    end

    // random ready divides the rate
    slowest = u_mem.arready_pct;
    if (u_mem.rvalid_pct < slowest) slowest = u_mem.rvalid_pct;
    if (u_mem.awready_pct < slowest) slowest = u_mem.awready_pct;
    if (u_mem.wready_pct < slowest) slowest = u_mem.wready_pct;
    if (slowest < 100) budget = budget * 100 / (slowest > 10 ? slowest : 10);
    max_cycles = 100_000 + longint'(test_runs) * budget;
    $display("watchdog: %0d cycles for %0d runs of the case", max_cycles, test_runs);
  endtask

  task automatic load_job(int job);
    /* verilator no_inline_task */
    string key;
    desc          = load_desc({case_dir, "/desc", job_suffix(job), ".txt"});
    key           = job == 0 ? "expect_result" : $sformatf("expect_result_%0d", job);
    expect_result = param_int(key);
    pyramid_only  = desc_pyramid_only(desc);
    expect_word.delete();
    expect_mask.delete();
    expect_flow_bytes = load_hex({case_dir, "/expect_flow", job_suffix(job), ".hex"}, 1, 1'b1);
    expect_pyr_bytes  = load_hex({case_dir, "/expect_pyr", job_suffix(job), ".hex"}, 1,
                                 PYR_LEVELS > 1);
    if (desc_valid(desc) != (expect_result != ResInvalid)) begin
      $fatal(1, "case: job %0d is %s by the testbench's rules but the model expects result %0d", job,
             desc_valid(desc) ? "valid" : "invalid", expect_result);
    end
    if (expect_result == ResDone) begin
      if (!pyramid_only && expect_flow_bytes != 4 * longint'(desc_width(desc)) * desc_height(desc)) begin
        $fatal(1, "case: expect_flow of job %0d holds %0d bytes, the frame needs %0d", job,
               expect_flow_bytes, 4 * desc_width(desc) * desc_height(desc));
      end
      if (PYR_LEVELS > 1 && expect_pyr_bytes != pyr_bytes_listed(desc)) begin
        $fatal(1, "case: expect_pyr of job %0d holds %0d bytes, the pyramid needs %0d", job,
               expect_pyr_bytes, pyr_bytes_listed(desc));
      end
    end
  endtask

  function automatic longint unsigned pyr_bytes_listed(desc_t d);
    longint unsigned n;
    n = 0;
    for (int unsigned l = 1; l < PYR_LEVELS; l++) begin
      n += longint'(pyr_row_bytes(d, l)) * level_dim(desc_height(d), l);
    end
    return n;
  endfunction

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic clocks(int n);
    /* verilator no_inline_task */
    repeat (n) @(posedge clk);
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, int expect_err = ExpectOkay);
    /* verilator no_inline_task */
    u_apb.apb_write(addr, data, 4'hf, expect_err);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input int expect_err = ExpectOkay);
    /* verilator no_inline_task */
    u_apb.apb_read(addr, data, expect_err);
    if (addr == RegStatus && data[0] == 1'b0 && data[4:2] == 3'h0) jobs_open = 1'b0;
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, string what);
    /* verilator no_inline_task */
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      $fatal(1, "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data,
             value, mask);
    end
  endtask

  task automatic read_status(output logic busy, output logic hold, output int queued, output int records);
    /* verilator no_inline_task */
    logic [31:0] data;
    reg_read(RegStatus, data);
    busy    = data[0];
    hold    = data[1];
    queued  = data[4:2];
    records = data[7:5];
  endtask

  task automatic expect_status(logic busy, logic hold, int queued, int records, string what);
    /* verilator no_inline_task */
    reg_expect(RegStatus, {24'h0, 3'(records), 3'(queued), hold, busy}, 32'hff, what);
  endtask

  task automatic write_desc(desc_t d);
    /* verilator no_inline_task */
    for (int i = 0; i < NumStaging; i++) reg_write(RegStaging + 12'(4 * i), d[i]);
  endtask

  task automatic push(int expect_err = ExpectOkay);
    /* verilator no_inline_task */
    reg_write(RegCtrl, CtrlPush, expect_err);
    push_cycle = u_mem.cycle;
    if (!u_apb.last_error) open_jobs();
  endtask

  function automatic void open_jobs();
    if (!jobs_open) open_cycle = u_mem.cycle;
    jobs_open = 1'b1;
  endfunction

  task automatic wait_record();
    /* verilator no_inline_task */
    logic [31:0] data;
    forever begin
      reg_read(RegCplInfo, data);
      if (data[31]) break;
      clocks(14);
    end
  endtask

  task automatic pop_record();
    /* verilator no_inline_task */
    reg_read(RegCplInfo, cpl_info);
    reg_read(RegCplAddr, cpl_addr);
    reg_read(RegCplCycles, cpl_cycles);
    if (!cpl_info[31]) $fatal(1, "completion: no record to pop");
    reg_write(RegCplPop, 32'h0);
  endtask

  task automatic expect_record(logic [15:0] tag, int result, logic [31:0] addr, string what);
    /* verilator no_inline_task */
    pop_record();
    $display("%s: record tag 0x%04h result %0d address 0x%08h cycles %0d", what, cpl_info[15:0],
             cpl_info[18:16], cpl_addr, cpl_cycles);
    if (cpl_info[15:0] !== tag || int'(cpl_info[18:16]) != result || cpl_addr !== addr) begin
      $fatal(1, "%s: record tag 0x%04h result %0d address 0x%08h, expected tag 0x%04h result %0d address 0x%08h",
             what, cpl_info[15:0], cpl_info[18:16], cpl_addr, tag, result, addr);
    end
  endtask

  task automatic reset_dut(int cycles = 8);
    /* verilator no_inline_task */
    rst_n <= 1'b0;
    jobs_open = 1'b0;
    clocks(cycles);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Memory checks
  // ===========================================================================

  // Every stored Q8.8 sample of the new pyramid, as a 16-bit word
  task automatic compare_pyramid(string what);
    /* verilator no_inline_task */
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    logic [32:0]     addr;
    logic [15:0]     got;
    logic [15:0]     want;
    longint unsigned errors;
    longint unsigned total;
    errors = 0;
    total  = 0;
    for (int unsigned l = 1; l < PYR_LEVELS; l++) begin
      new_region(desc, l, start, stride, rows, row_bytes);
      for (longint unsigned y = 0; y < rows; y++) begin
        for (longint unsigned x = 0; x < row_bytes / SampleBytes; x++) begin
          addr = 33'(start + y * stride + SampleBytes * x);
          got  = {u_mem.get_byte(addr + 33'd1), u_mem.get_byte(addr)};
          want = {expect_get(addr + 33'd1), expect_get(addr)};
          total++;
          if (got === want) continue;
          errors++;
          if (errors <= 12) begin
            $display("%s: level %0d sample (x %0d, y %0d) at 0x%09h is 0x%04h, expected 0x%04h", what, l, x,
                     y, addr, got, want);
          end
        end
      end
    end
    if (errors != 0) $fatal(1, "%s: %0d of %0d pyramid samples differ", what, errors, total);
    $display("%s: %0d pyramid samples match", what, total);
  endtask

  task automatic compare_expected(string what);
    /* verilator no_inline_task */
    longint unsigned     errors;
    longint unsigned     total;
    logic [AxiDataW-1:0] got;
    logic [32:0]         addr;
    longint unsigned     offset;
    errors = 0;
    total  = 0;
    foreach (expect_word[word]) begin
      got = u_mem.get_word({word, 4'h0});
      for (int k = 0; k < AxiStrbW; k++) begin
        if (!expect_mask[word][k]) continue;
        total++;
        if (got[8*k+:8] === expect_word[word][8*k+:8]) continue;
        errors++;
        if (errors > 12) continue;
        addr   = {word, 4'(k)};
        offset = longint'(addr) - longint'(desc[DFlowBase]);
        if (addr >= 33'(desc[DFlowBase]) && offset < longint'(desc[DFlowStride]) * desc_height(desc)) begin
          $display("%s: flow byte 0x%09h (x %0d, y %0d, byte %0d) is 0x%02h, expected 0x%02h", what, addr,
                   (offset % desc[DFlowStride]) / 4, offset / desc[DFlowStride], offset % 4, got[8*k+:8],
                   expect_word[word][8*k+:8]);
        end else begin
          $display("%s: byte 0x%09h is 0x%02h, expected 0x%02h", what, addr, got[8*k+:8],
                   expect_word[word][8*k+:8]);
        end
      end
    end
    if (total == 0) $fatal(1, "%s: nothing to compare", what);
    if (errors != 0) $fatal(1, "%s: %0d of %0d expected bytes differ", what, errors, total);
    $display("%s: %0d expected bytes match", what, total);
  endtask

  // Level-0 flow read back from memory, one word a pixel in raster order
  bit flow_dumped = 1'b0;

  task automatic dump_flow(string what);
    /* verilator no_inline_task */
    string           path;
    int              fd;
    longint unsigned addr;
    logic [31:0]     word;
    if (!$value$plusargs("flow_dump=%s", path)) return;
    if (pyramid_only || expect_result != ResDone) $fatal(1, "%s: the last job has no flow to dump", what);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "%s: cannot write %s", what, path);
    for (longint unsigned y = 0; y < desc_height(desc); y++) begin
      for (longint unsigned x = 0; x < desc_width(desc); x++) begin
        addr = longint'(desc[DFlowBase]) + y * desc[DFlowStride] + 4 * x;
        for (int k = 0; k < 4; k++) word[8*k+:8] = u_mem.get_byte(33'(addr + k));
        $fwrite(fd, "%08h\n", word);
      end
    end
    $fclose(fd);
    flow_dumped = 1'b1;
    $display("%s: level-0 flow of %0dx%0d pixels written to %s", what, desc_width(desc), desc_height(desc),
             path);
  endtask

  // Invert the expected bytes so a job that writes nothing cannot pass
  task automatic poison_expected();
    /* verilator no_inline_task */
    foreach (expect_word[word]) begin
      for (int k = 0; k < AxiStrbW; k++) begin
        if (expect_mask[word][k]) u_mem.put_byte({word, 4'(k)}, ~expect_word[word][8*k+:8]);
      end
    end
  endtask

  task automatic expect_idle_bus(string what);
    /* verilator no_inline_task */
    if (u_mem.outstanding_reads() != 0 || u_mem.outstanding_writes() != 0 || u_mem.pending_wbeats() != 0) begin
      $fatal(1, "%s: %0d reads, %0d writes and %0d W beats outstanding after the completion record", what,
             u_mem.outstanding_reads(), u_mem.outstanding_writes(), u_mem.pending_wbeats());
    end
    if (arvalid || awvalid || wvalid) $fatal(1, "%s: a VALID is high after the completion record", what);
  endtask

  // ===========================================================================
  // Pass monitor
  // ===========================================================================

  // Every read is placed in a pass by its ID and the buffer it reads, after
  // the read ID table of the datasheet. Later passes of one level carry the
  // same streams, so they show as one span.
  localparam int PassPyramid = 0;
  localparam int PassFirst   = 1;
  localparam int PassLater   = 2;
  localparam int PassUnknown = 3;

  typedef struct {
    int              kind;
    int              level;
    longint unsigned open_cycle;
    longint unsigned first_ar;
    longint unsigned last_b;
    longint unsigned fills;
    longint unsigned fill_beats;
    longint unsigned fill_trip_max;
  } pass_t;

  bit              pass_watch = 1'b0;
  bit              watch_on   = 1'b0;
  pass_t           passes[$];
  pass_t           passes_expected[$];
  longint unsigned watch_open_cycle;
  longint unsigned watch_last_b;
  longint unsigned watch_reads;
  longint unsigned watch_aw;
  longint unsigned watch_wlast;
  longint unsigned watch_b;
  longint unsigned fill_ar_cycles[$];

  function automatic string pass_name(int kind, int level);
    case (kind)
      PassPyramid: return "pyramid pass";
      PassFirst:   return $sformatf("first pass of level %0d", level);
      PassLater:   return $sformatf("later passes of level %0d", level);
      default:     return "no pass";
    endcase
  endfunction

  function automatic bit in_rows(longint unsigned addr, longint unsigned bytes, longint unsigned start,
                                 longint unsigned stride, int unsigned rows, int unsigned row_bytes);
    if (addr < start || stride == 0) return 1'b0;
    if ((addr - start) / stride >= rows) return 1'b0;
    return (addr - start) % stride + bytes <= r16(row_bytes);
  endfunction

  function automatic void read_pass(int unsigned id, longint unsigned addr, longint unsigned bytes,
                                    int current_level, output int kind, output int level);
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    int unsigned     width;
    kind  = PassUnknown;
    level = -1;
    if (id == 0) begin
      new_region(desc, 0, start, stride, rows, row_bytes);
      if (PYR_LEVELS > 1 && in_rows(addr, bytes, start, stride, rows, row_bytes)) begin
        kind  = PassPyramid;
        level = 0;
        return;
      end
      for (int unsigned l = 0; l < PYR_LEVELS; l++) begin
        i1_region(desc, l, start, stride, rows, row_bytes);
        if (in_rows(addr, bytes, start, stride, rows, row_bytes)) begin
          kind  = PassFirst;
          level = l;
          return;
        end
        flow_region(desc, l, start, stride, rows, row_bytes);
        if (in_rows(addr, bytes, start, stride, rows, row_bytes)) begin
          kind  = PassLater;
          level = l;
          return;
        end
      end
    end else if (id == 1) begin
      for (int unsigned l = 1; l < PYR_LEVELS; l++) begin
        flow_region(desc, l, start, stride, rows, row_bytes);
        if (in_rows(addr, bytes, start, stride, rows, row_bytes)) begin
          kind  = PassFirst;
          level = l - 1;
          return;
        end
      end
      if (current_level >= 0) begin
        width = level_dim(desc_width(desc), current_level);
        if (in_rows(addr, bytes, desc[DWorkBase], r16(8 * width), level_dim(desc_height(desc), current_level),
                    8 * width)) begin
          kind  = PassLater;
          level = current_level;
        end
      end
    end else if (id == FillArId) begin
      for (int unsigned l = 0; l < PYR_LEVELS; l++) begin
        new_region(desc, l, start, stride, rows, row_bytes);
        if (in_rows(addr, bytes, start, stride, rows, row_bytes)) begin
          kind  = PassFirst;
          level = l;
          return;
        end
      end
    end
  endfunction

  // Passes of a job in datasheet order: the pyramid pass, then the first
  // pass of every level from the coarsest, each followed by its later passes
  task automatic watch_start(desc_t d);
    /* verilator no_inline_task */
    pass_t p;
    passes.delete();
    passes_expected.delete();
    fill_ar_cycles.delete();
    p = '{default: 0};
    if (desc_valid(d)) begin
      if (PYR_LEVELS > 1) begin
        p.kind = PassPyramid;
        passes_expected.push_back(p);
      end
      for (int l = int'(PYR_LEVELS) - 1; l >= 0 && !desc_pyramid_only(d); l--) begin
        p.kind  = PassFirst;
        p.level = l;
        passes_expected.push_back(p);
        if (level_iters(d, l) > NUM_STAGES) begin
          p.kind = PassLater;
          passes_expected.push_back(p);
        end
      end
    end
    watch_open_cycle = u_mem.cycle;
    watch_last_b     = u_mem.cycle;
    watch_reads      = 0;
    watch_aw         = 0;
    watch_wlast      = 0;
    watch_b          = 0;
    watch_on         = pass_watch;
  endtask

  function automatic void pass_open(int kind, int level);
    pass_t p;
    if (watch_reads != 0 || watch_aw != watch_b || watch_wlast != watch_b) begin
      $fatal(1, "pass monitor: the %s starts at cycle %0d with %0d reads and %0d writes outstanding",
             pass_name(kind, level), u_mem.cycle, watch_reads,
             (watch_aw > watch_wlast ? watch_aw : watch_wlast) - watch_b);
    end
    if (passes.size() >= passes_expected.size()) begin
      $fatal(1, "pass monitor: a read of the %s at cycle %0d, after the last pass of the job",
             pass_name(kind, level), u_mem.cycle);
    end
    if (passes_expected[passes.size()].kind != kind || passes_expected[passes.size()].level != level) begin
      $fatal(1, "pass monitor: the %s starts at cycle %0d, the job runs the %s next", pass_name(kind, level),
             u_mem.cycle, pass_name(passes_expected[passes.size()].kind,
                                    passes_expected[passes.size()].level));
    end
    if (passes.size() != 0) passes[$].last_b = watch_last_b;
    p            = '{default: 0};
    p.kind       = kind;
    p.level      = level;
    p.open_cycle = passes.size() == 0 ? watch_open_cycle : watch_last_b;
    p.first_ar   = u_mem.cycle;
    passes.push_back(p);
  endfunction

  // The address handshake is taken first, so a response in the same cycle
  // still counts as outstanding when a new pass begins
  always @(posedge clk) begin : pass_monitor
    int              kind;
    int              level;
    longint unsigned trip;
    if (watch_on && rst_n) begin
      if (arvalid && arready) begin
        read_pass(arid, araddr, (longint'(arlen) + 1) * BeatBytes, passes.size() == 0 ? -1 : passes[$].level,
                  kind, level);
        if (kind == PassUnknown) begin
          $fatal(1, "pass monitor: read ID %0d at 0x%08h, %0d beats, is no stream of the job", arid, araddr,
                 arlen + 1);
        end
        if (arid == FillArId && int'(arlen) + 1 > LineBeats) begin
          $fatal(1, "pass monitor: line fill of %0d beats at 0x%08h, a line is %0d", arlen + 1, araddr,
                 LineBeats);
        end
        if (passes.size() == 0 || passes[$].kind != kind || passes[$].level != level) pass_open(kind, level);
        if (arid == FillArId) begin
          passes[$].fills++;
          passes[$].fill_beats += longint'(arlen) + 1;
          fill_ar_cycles.push_back(u_mem.cycle);
        end
        watch_reads++;
      end
      if (rvalid && rready && rlast) begin
        if (watch_reads == 0) $fatal(1, "pass monitor: RLAST with no read outstanding");
        watch_reads--;
        if (rid == FillArId) begin
          if (fill_ar_cycles.size() == 0) $fatal(1, "pass monitor: RLAST of ID %0d with no fill outstanding", rid);
          trip = u_mem.cycle - fill_ar_cycles.pop_front();
          if (trip > passes[$].fill_trip_max) passes[$].fill_trip_max = trip;
        end
      end
      if (awvalid && awready) watch_aw++;
      if (wvalid && wready && wlast) watch_wlast++;
      if (bvalid && bready) begin
        watch_b++;
        watch_last_b = u_mem.cycle;
      end
    end
  end

  task automatic watch_finish(string what);
    /* verilator no_inline_task */
    longint unsigned pixels;
    longint unsigned span;
    if (!watch_on) return;
    watch_on = 1'b0;
    if (passes.size() != 0) passes[$].last_b = watch_last_b;
    if (passes.size() != passes_expected.size()) begin
      $fatal(1, "%s: %0d passes seen at the AXI port, the job runs %0d", what, passes.size(),
             passes_expected.size());
    end
    foreach (passes[i]) begin
      pixels = longint'(level_dim(desc_width(desc), passes[i].level)) * level_dim(desc_height(desc), passes[i].level);
      span   = passes[i].last_b - passes[i].open_cycle;
      $display("%s: %s, cycles %0d to %0d (%0d), first read at %0d, %0d.%02d cycles a pixel, %0d fills of %0d beats, fill round trip up to %0d",
               what, pass_name(passes[i].kind, passes[i].level), passes[i].open_cycle, passes[i].last_b, span,
               passes[i].first_ar, span / pixels, span * 100 / pixels % 100, passes[i].fills,
               passes[i].fill_beats, passes[i].fill_trip_max);
    end
  endtask

  // ===========================================================================
  // Job runs
  // ===========================================================================

  longint unsigned stat_rd_beats;
  longint unsigned stat_wr_beats;
  longint unsigned stat_handshakes;
  longint unsigned stat_valid_cycles;
  longint unsigned stat_fill_beats;

  task automatic stats_mark();
    /* verilator no_inline_task */
    stat_rd_beats     = u_mem.rd_beats;
    stat_wr_beats     = u_mem.wr_beats;
    stat_handshakes   = u_mem.handshakes;
    stat_valid_cycles = u_mem.valid_cycles;
    stat_fill_beats   = u_mem.rd_beats_id[FillArId];
  endtask

  function automatic longint unsigned stats_fill_beats();
    return u_mem.rd_beats_id[FillArId] - stat_fill_beats;
  endfunction

  function automatic longint unsigned stats_bytes();
    return (u_mem.rd_beats - stat_rd_beats + u_mem.wr_beats - stat_wr_beats) * BeatBytes;
  endfunction

  // Push the current job and check its record, bus and memory
  task automatic run_job(string what, bit check_memory = 1'b1);
    /* verilator no_inline_task */
    longint unsigned observed;
    set_windows(desc, 1'b0);
    stats_mark();
    write_desc(desc);
    watch_start(desc);
    push();
    wait_record();
    observed = u_mem.cycle;
    expect_idle_bus(what);
    watch_finish(what);
    expect_record(desc[DTag][15:0], expect_result, 32'h0, what);
    if (longint'(cpl_cycles) > observed - push_cycle + 1) begin
      $fatal(1, "%s: CPL_CYCLES %0d exceeds the %0d cycles from the push to the record", what, cpl_cycles,
             observed - push_cycle + 1);
    end
    if (expect_result == ResInvalid) begin
      if (u_mem.handshakes != stat_handshakes || u_mem.valid_cycles != stat_valid_cycles) begin
        $fatal(1, "%s: the invalid job made %0d bus handshakes", what, u_mem.handshakes - stat_handshakes);
      end
      reg_expect(RegIrqStatus, 32'h2, 32'h7, what);
      expect_status(1'b0, 1'b1, 0, 0, what);
      push(ExpectError);
      reg_expect(RegSticky, 32'h2, 32'h3, what);
      reg_write(RegSticky, 32'h3);
      reg_write(RegCtrl, CtrlClear);
      expect_status(1'b0, 1'b0, 0, 0, what);
    end else begin
      reg_expect(RegIrqStatus, 32'h1, 32'h7, what);
      expect_status(1'b0, 1'b0, 0, 0, what);
    end
    reg_write(RegIrqStatus, 32'h7);
    reg_expect(RegIrqStatus, 32'h0, 32'h7, what);
    if (check_memory && expect_result == ResDone) begin
      if (PYR_LEVELS > 1) compare_pyramid(what);
      compare_expected(what);
    end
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
    /* verilator no_inline_task */
    string       seed_name;
    int unsigned value;
    if ($value$plusargs("seed_name=%s", seed_name)) u_mem.seed = name_hash(seed_name);
    if ($value$plusargs("rd_latency=%d", value)) u_mem.rd_latency = value;
    if ($value$plusargs("wr_latency=%d", value)) u_mem.wr_latency = value;
    if ($value$plusargs("ready_pct=%d", value)) begin
      u_mem.awready_pct = value;
      u_mem.wready_pct  = value;
      u_mem.arready_pct = value;
      u_mem.rvalid_pct  = value;
      u_mem.bvalid_pct  = value;
    end
    if ($test$plusargs("reorder")) u_mem.reorder = 1'b1;
    if ($test$plusargs("axi_trace")) u_mem.trace = 1'b1;
    if ($test$plusargs("interleave")) u_mem.interleave = 1'b1;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    // a test may tighten the quiet window to measure its margin, never loosen it
    if ($value$plusargs("quiet_slack=%d", value)) begin
      if (value > 6) $fatal(1, "quiet_slack=%0d is looser than the datasheet's six cycles", value);
      u_mem.quiet_slack = value;
    end

    // one idle cycle between APB transfers unless a test asks for none
    u_apb.idle_cycles = 1;
    if ($value$plusargs("apb_idle=%d", value)) u_apb.idle_cycles = value;
  endtask

  // ===========================================================================
  // Tests: jobs from the model
  // ===========================================================================

  task automatic test_case_job();
    /* verilator no_inline_task */
    int          repeats;
    longint unsigned bytes;
    string       name;
    int unsigned target;
    load_case();
    pass_watch = 1'b1;
    if (!$value$plusargs("repeat=%d", repeats)) repeats = 1;
    if (repeats < 1) $fatal(1, "test: +repeat must be at least 1");

    // unused levels carry out-of-range counts that must be ignored
    if ($test$plusargs("unused_iters_garbage")) begin
      for (int unsigned l = PYR_LEVELS; l < MaxLevels; l++) begin
        desc[DIters] = (desc[DIters] & ~(32'hff << (8 * l))) | (32'(l == 3 ? 8'h7f : 8'h00) << (8 * l));
      end
    end
    if ($test$plusargs("require_saturation")) expect_flow_property(1'b1);
    if ($test$plusargs("require_outside")) expect_flow_property(1'b0);

    // the last run's memory is checked after its figures are printed
    for (int r = 0; r < repeats; r++) begin
      if (r > 0) poison_expected();
      run_job($sformatf("job run %0d", r), r < repeats - 1);
      bytes = stats_bytes();
      $display("job run %0d: %0d cycles, %0d bus bytes, %0d.%02d bytes per level-0 pixel", r, cpl_cycles,
               bytes, bytes / (desc_width(desc) * desc_height(desc)),
               (bytes * 100 / (desc_width(desc) * desc_height(desc))) % 100);
    end

    if ($value$plusargs("figure_cycles=%s", name)) begin
      if (!$value$plusargs("target_cycles=%d", target)) $fatal(1, "figure: +target_cycles is missing");
      figure(name, cpl_cycles, target, 1);
    end
    if ($value$plusargs("figure_bytes=%s", name)) begin
      if (!$value$plusargs("target_bytes=%d", target)) $fatal(1, "figure: +target_bytes is missing");
      figure(name, real'(bytes) / real'(desc_width(desc) * desc_height(desc)), target, 0);
    end
    if ($value$plusargs("report_cycles=%s", name)) begin
      $display("figure: %s %0d target none REPORTED", name, cpl_cycles);
    end
    if ($value$plusargs("bound_cycles=%s", name)) begin
      target = int'(small_row_bound(desc));
      if (stats_fill_beats() > bound_fill_beats) begin
        $fatal(1, "figure: %0d line-fill beats, but the bound of %s holds for at most %0d", stats_fill_beats(),
               name, bound_fill_beats);
      end
      $display("figure: %s takes %0d line-fill beats of at most %0d", name, stats_fill_beats(), bound_fill_beats);
      figure(name, cpl_cycles, target, 1);
    end
    if ($value$plusargs("first_pass_target=%d", target)) first_pass_figures(real'(target), 1'b0);
    else if ($test$plusargs("first_pass_bound")) first_pass_figures(0.0, 1'b1);

    if (expect_result == ResDone) begin
      if (PYR_LEVELS > 1) compare_pyramid($sformatf("job run %0d", repeats - 1));
      compare_expected($sformatf("job run %0d", repeats - 1));
    end
    dump_flow("case");
    if (figures_missed != 0) $fatal(1, "figure: %0d figures miss their targets", figures_missed);
  endtask

  // Rate bound for rows under 256 bytes, term by term as the datasheet gives
  // it. The bus model registers R and B, so L and Lw are one cycle longer
  // than its latency settings.
  function automatic longint unsigned rd_lat();
    return longint'(u_mem.rd_latency) + 1;
  endfunction

  function automatic longint unsigned wr_lat();
    return longint'(u_mem.wr_latency) + 1;
  endfunction

  function automatic longint unsigned row_beats(longint unsigned row_bytes);
    longint unsigned beats;
    beats = r16(row_bytes) / BeatBytes;
    return beats < MaxBurst ? beats : MaxBurst;
  endfunction

  // Reads: eight bursts a round, each holding its slot for L plus its beats
  // and two cycles of turn-around, or eight bursts of R beats if that is
  // longer. The last round is delivered and its last row taken after that.
  localparam longint unsigned ReadSetup = 7;
  localparam longint unsigned SlotTurn = 2;

  function automatic longint unsigned read_time(longint unsigned bursts, longint unsigned beats,
                                                longint unsigned total_beats, longint unsigned width);
    longint unsigned round;
    longint unsigned cycles;
    if (bursts == 0) return 0;
    round = rd_lat() + beats + SlotTurn;
    if (MaxRdOut * beats > round) round = MaxRdOut * beats;
    cycles = ((bursts + MaxRdOut - 1) / MaxRdOut - 1) * round + MaxRdOut * beats + width;
    return cycles > total_beats ? cycles : total_beats;
  endfunction

  // Writes: eight bursts a round, each holding its slot from AW to B, or the
  // W beats if they take longer
  function automatic longint unsigned write_time(longint unsigned bursts, longint unsigned beats,
                                                 longint unsigned total_beats);
    longint unsigned cycles;
    cycles = (bursts + MaxWrOut - 1) / MaxWrOut * (wr_lat() + beats + 5);
    return cycles > total_beats ? cycles : total_beats;
  endfunction

  function automatic longint unsigned stream_bursts(desc_t d, string stream, int unsigned level);
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    unique case (stream)
      "i1":   i1_region(d, level, start, stride, rows, row_bytes);
      "new":  new_region(d, level, start, stride, rows, row_bytes);
      "flow": flow_region(d, level, start, stride, rows, row_bytes);
      default: begin
        rows      = level_dim(desc_height(d), level);
        row_bytes = 8 * level_dim(desc_width(d), level);
        start     = d[DWorkBase];
        stride    = r16(row_bytes);
      end
    endcase
    return region_bursts(start, stride, rows, row_bytes);
  endfunction

  function automatic longint unsigned stream_beats(desc_t d, string stream, int unsigned level);
    unique case (stream)
      "i1", "new": return row_beats(level == 0 ? desc_width(d) : pyr_row_bytes(d, level));
      "flow":      return row_beats(4 * level_dim(desc_width(d), level));
      default:     return row_beats(8 * level_dim(desc_width(d), level));
    endcase
  endfunction

  function automatic longint unsigned stream_total(desc_t d, string stream, int unsigned level);
    longint unsigned row_bytes;
    unique case (stream)
      "i1", "new": row_bytes = level == 0 ? desc_width(d) : pyr_row_bytes(d, level);
      "flow":      row_bytes = 4 * level_dim(desc_width(d), level);
      default:     row_bytes = 8 * level_dim(desc_width(d), level);
    endcase
    return longint'(level_dim(desc_height(d), level)) * (r16(row_bytes) / BeatBytes);
  endfunction

  function automatic longint unsigned larger(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  // Line-fill beats of all first passes when every I2 row is filled once
  longint unsigned bound_fill_beats;

  function automatic longint unsigned small_row_bound(desc_t d);
    longint unsigned total;
    longint unsigned w;
    longint unsigned h;
    longint unsigned beats;
    longint unsigned pixels;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned start;
    longint unsigned drain;
    longint unsigned fills;
    longint unsigned written;
    longint unsigned tail;
    int unsigned     iters;
    int unsigned     active;
    int unsigned     coarse;

    // descriptor check and layout: three products a level and three for level 0, one a clock
    total = 3 * (longint'(PYR_LEVELS) + 1) + 9;

    // write tail of the last burst, then the pass change
    tail  = MaxBurst + wr_lat() + 5 + 5;
    bound_fill_beats = 0;

    if (PYR_LEVELS > 1) begin
      w      = desc_width(d);
      h      = desc_height(d);
      reads   = read_time(stream_bursts(d, "new", 0), stream_beats(d, "new", 0), stream_total(d, "new", 0), w);
      writes  = 0;
      beats   = 0;
      written = 0;
      drain   = 0;
      for (int unsigned l = 1; l < PYR_LEVELS; l++) begin
        writes  += stream_bursts(d, "new", l);
        beats   = larger(beats, stream_beats(d, "new", l));
        written += stream_total(d, "new", l);
        // right-edge slots, a replicated row below the frame at an odd height and stage pipeline
        drain   += (2 * ((longint'(level_dim(desc_width(d), l - 1)) + 1) / 2) + 1)
            * longint'(level_dim(desc_height(d), l - 1) % 2) + 2 + 6;
      end
      writes = write_time(writes, beats, written);
      pixels = larger(larger(w * h + 2 * h, reads), writes);
      total += ReadSetup + rd_lat() + 5 + pixels + drain + tail;
    end
    if (desc_pyramid_only(d)) return total + 1;

    for (int l = int'(PYR_LEVELS) - 1; l >= 0; l--) begin
      w      = level_dim(desc_width(d), l);
      h      = level_dim(desc_height(d), l);
      iters  = level_iters(d, l);
      coarse = l + 1 < int'(PYR_LEVELS) ? l + 1 : 0;
      for (int unsigned done = 0; done < iters; done += NUM_STAGES) begin
        active = iters - done < NUM_STAGES ? iters - done : NUM_STAGES;
        if (done == 0) begin
          beats = stream_beats(d, "i1", l);
          if (coarse != 0) beats = larger(beats, stream_beats(d, "flow", coarse));
          reads = read_time(stream_bursts(d, "i1", l) + (coarse != 0 ? stream_bursts(d, "flow", coarse) : 0),
                            beats, stream_total(d, "i1", l) + (coarse != 0 ? stream_total(d, "flow", coarse) : 0),
                            w);
          if (active < iters) begin
            writes = write_time(stream_bursts(d, "flow", l) + stream_bursts(d, "rec", l),
                                larger(stream_beats(d, "flow", l), stream_beats(d, "rec", l)),
                                stream_total(d, "flow", l) + stream_total(d, "rec", l));
          end else begin
            writes = write_time(stream_bursts(d, "flow", l), stream_beats(d, "flow", l),
                                stream_total(d, "flow", l));
          end
          fills = stream_total(d, "new", l);
          bound_fill_beats += fills;
          start = ReadSetup + rd_lat() + 5 + rd_lat() + 8 * beats + 24;

          // pads, then the chain latency with the gradient unit
          drain = (w + 1) * (1 + active) + 21 * active + 19 + 2;
        end else begin
          beats  = larger(stream_beats(d, "flow", l), stream_beats(d, "rec", l));
          reads  = read_time(stream_bursts(d, "flow", l) + stream_bursts(d, "rec", l), beats,
                             stream_total(d, "flow", l) + stream_total(d, "rec", l), w);
          writes = write_time(stream_bursts(d, "flow", l), stream_beats(d, "flow", l), stream_total(d, "flow", l));
          fills  = 0;
          start  = ReadSetup + rd_lat() + 5 + beats + 1;
          drain  = (w + 1) * active + 21 * active + 2;
        end
        pixels = larger(larger(w * h + fills, reads), writes);
        total += start + pixels + drain + tail;
      end
    end

    // the completion record follows the last B one cycle later than a pass start
    return total + 1;
  endfunction

  // Every figure is an upper bound; a miss fails the test after the memory check
  int unsigned figures_missed = 0;

  task automatic figure(string name, real value, real target, bit whole);
    /* verilator no_inline_task */
    string verdict;
    verdict = value <= target ? "PASS" : "FAIL";
    if (whole) $display("figure: %s %0d target %0d %s", name, longint'(value), longint'(target), verdict);
    else $display("figure: %s %0.2f target %0.2f %s", name, value, target, verdict);
    if (value > target) figures_missed++;
  endtask

  // Cycles a pixel of every first pass of the last run, from the last B of
  // the pass before it to its own last B, against a fixed target or against
  // the worst case at the pass's own fill round trip
  task automatic first_pass_figures(real target, bit at_round_trip);
    /* verilator no_inline_task */
    longint unsigned pixels;
    real             limit;
    int              seen;
    seen = 0;
    foreach (passes[i]) begin
      if (passes[i].kind != PassFirst) continue;
      pixels = longint'(level_dim(desc_width(desc), passes[i].level)) *
               level_dim(desc_height(desc), passes[i].level);
      limit = at_round_trip ? first_pass_bound(passes[i].fill_trip_max) : target;
      figure($sformatf("first_pass_cycles_per_pixel_level_%0d", passes[i].level),
             real'(passes[i].last_b - passes[i].open_cycle) / real'(pixels), limit, 0);
      seen++;
    end
    if (seen != int'(PYR_LEVELS)) $fatal(1, "figure: %0d first passes seen, the job has %0d levels", seen, PYR_LEVELS);
  endtask

  // The stated round trip runs from the fill's issue in the warp unit to its
  // last beat leaving the response buffer, 6 cycles more than the port sees
  // from AR to the last R beat. A wait for the AR channel is not seen at the
  // port, so the bound taken here is never looser than the stated one.
  localparam int unsigned WarpTripCycles = 6;

  function automatic real first_pass_bound(longint unsigned port_trip);
    real trip;
    trip = real'(port_trip + WarpTripCycles);
    return (trip > 128.0 ? trip / 8.0 : 16.0) + 1.0;
  endfunction

  // Check that the expected flow really exercises what the test claims
  function automatic void expect_flow_property(bit saturation);
    logic [15:0]     u;
    logic [15:0]     v;
    longint unsigned offset;
    longint          x;
    longint          y;
    longint          px;
    longint          py;
    int              hits;
    string           what;
    hits = 0;
    what = saturation ? "saturated" : "pointing outside the frame";
    for (longint unsigned row = 0; row < desc_height(desc); row++) begin
      for (longint unsigned col = 0; col < desc_width(desc); col++) begin
        offset = longint'(desc[DFlowBase]) + row * desc[DFlowStride] + 4 * col;
        u = {expect_get(33'(offset + 1)), expect_get(33'(offset))};
        v = {expect_get(33'(offset + 3)), expect_get(33'(offset + 2))};
        if (saturation) begin
          if (u == 16'h7fff || u == 16'h8000 || v == 16'h7fff || v == 16'h8000) hits++;
        end else begin
          x  = longint'(col) * 128 + longint'($signed(u));
          y  = longint'(row) * 128 + longint'($signed(v));
          px = (longint'(desc_width(desc)) - 1) * 128;
          py = (longint'(desc_height(desc)) - 1) * 128;
          if (x < 0 || y < 0 || x > px || y > py) hits++;
        end
      end
    end
    if (hits == 0) $fatal(1, "case: no flow word is %s, so the test does not exercise it", what);
    $display("case: %0d flow words %s", hits, what);
  endfunction

  task automatic test_sequence();
    /* verilator no_inline_task */
    load_case();
    pass_watch = 1'b1;
    for (int job = 0; job < case_jobs; job++) begin
      if (job > 0) load_job(job);
      run_job($sformatf("sequence job %0d (%s)", job, desc_pyramid_only(desc) ? "pyramid" : "flow"));
    end
    dump_flow("sequence");
  endtask

  // ===========================================================================
  // Tests: failures
  // ===========================================================================

  function automatic int unsigned bursts_per_row(longint unsigned row_bytes);
    return int'((r16(row_bytes) + MaxBurst * BeatBytes - 1) / (MaxBurst * BeatBytes));
  endfunction

  // Bursts that cover rows of a region, split at row ends and 4 KB boundaries
  function automatic longint unsigned region_bursts(longint unsigned start, longint unsigned stride,
                                                    int unsigned rows, int unsigned row_bytes);
    longint unsigned count;
    longint unsigned addr;
    longint unsigned row_end;
    longint unsigned piece;
    count = 0;
    for (longint unsigned y = 0; y < rows; y++) begin
      addr    = start + y * stride;
      row_end = addr + r16(row_bytes);
      while (addr < row_end) begin
        piece = row_end - addr;
        if (piece > MaxBurst * BeatBytes) piece = MaxBurst * BeatBytes;
        if (4096 - addr % 4096 < piece) piece = 4096 - addr % 4096;
        addr += piece;
        count++;
      end
    end
    return count;
  endfunction

  // Rerun the loaded job after a failure and check its output
  task automatic rerun_after_failure(string what);
    /* verilator no_inline_task */
    u_mem.inj_r_on = 1'b0;
    u_mem.inj_b_on = 1'b0;
    u_mem.inj_r_arm++;
    u_mem.inj_b_arm++;
    u_mem.quiet_from_ext = 0;
    clocks(2);
    poison_expected();
    run_job({what, " rerun"});
  endtask

  // Failed job: the record, the hold, a refused push and the clear
  task automatic check_failure(string what, int result, logic [31:0] addr, bit hold_cleared = 1'b0);
    /* verilator no_inline_task */
    logic busy;
    logic hold;
    int   queued;
    int   records;
    wait_record();
    expect_idle_bus(what);
    expect_record(desc[DTag][15:0], result, addr, what);
    reg_expect(RegIrqStatus, result == ResAborted ? 32'h4 : 32'h2, 32'h7, what);
    reg_write(RegIrqStatus, 32'h7);
    read_status(busy, hold, queued, records);
    if (busy || queued != 0 || records != 0 || hold == hold_cleared) begin
      $fatal(1, "%s: STATUS busy %0b hold %0b queued %0d records %0d after the failed job", what, busy, hold,
             queued, records);
    end
    if (!hold_cleared) begin
      push(ExpectError);
      reg_expect(RegSticky, 32'h2, 32'h3, what);
      reg_write(RegSticky, 32'h2);
      reg_expect(RegSticky, 32'h0, 32'h3, what);
      expect_status(1'b0, 1'b1, 0, 0, what);
      reg_write(RegCtrl, CtrlClear);
      expect_status(1'b0, 1'b0, 0, 0, what);
    end
  endtask

  // Bus error on R or B at one pass kind, then a clean rerun
  task automatic test_bus_error();
    /* verilator no_inline_task */
    string           channel;
    string           response;
    string           stage;
    int unsigned     level;
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    int unsigned     nth;
    logic [1:0]      resp;
    string           pass_kind;
    load_case();
    if (!$value$plusargs("err_channel=%s", channel)) $fatal(1, "test: +err_channel=r|b is missing");
    if (!$value$plusargs("err_resp=%s", response)) $fatal(1, "test: +err_resp=slverr|decerr is missing");
    if (!$value$plusargs("err_stage=%s", stage)) $fatal(1, "test: +err_stage=pyr|l<N> is missing");
    resp = response == "decerr" ? 2'b11 : 2'b10;

    if (!$value$plusargs("err_pass=%s", pass_kind)) pass_kind = "first";

    // I1 reads or flow writes of a level, new frame reads or level 1 writes
    // of the pyramid pass; the nth burst lies about half way down the region
    if (stage == "pyr") begin
      if (PYR_LEVELS < 2) $fatal(1, "test: the build has no pyramid pass");
      new_region(desc, channel == "r" ? 0 : 1, start, stride, rows, row_bytes);
      nth = (rows / 2) * bursts_per_row(row_bytes) + 1;
    end else begin
      level = stage.substr(1, stage.len() - 1).atoi();
      if (level >= PYR_LEVELS) $fatal(1, "test: level %0d is not in the build", level);
      if (pass_kind == "later") begin
        // flow reads on ID 0 come only in later passes, and the flow writes
        // of the first pass are counted past
        if (level_iters(desc, level) <= NUM_STAGES) $fatal(1, "test: level %0d has no later pass", level);
        flow_region(desc, level, start, stride, rows, row_bytes);
        nth = int'(region_bursts(start, stride, rows / 2, row_bytes)) + 1;
        if (channel == "b") nth += int'(region_bursts(start, stride, rows, row_bytes));
      end else begin
        if (channel == "r") i1_region(desc, level, start, stride, rows, row_bytes);
        else flow_region(desc, level, start, stride, rows, row_bytes);
        nth = (rows / 2) * bursts_per_row(row_bytes) + 1;
      end
    end
    $display("bus error: %s on %s at the burst %0d into 0x%09h..0x%09h (%s pass)", response, channel, nth,
             start, start + stride * rows, pass_kind);

    if (channel == "r") begin
      u_mem.inj_r_resp = resp;
      u_mem.inj_r_lo   = 33'(start);
      u_mem.inj_r_hi   = 33'(start + stride * rows);
      u_mem.inj_r_nth  = nth;
      u_mem.inj_r_ids  = 'b001;
      u_mem.inj_r_on   = 1'b1;
      u_mem.inj_r_arm++;
    end else begin
      u_mem.inj_b_resp = resp;
      u_mem.inj_b_lo   = 33'(start);
      u_mem.inj_b_hi   = 33'(start + stride * rows);
      u_mem.inj_b_nth  = nth;
      u_mem.inj_b_on   = 1'b1;
      u_mem.inj_b_arm++;
    end
    clocks(2);

    set_windows(desc, 1'b0);
    write_desc(desc);
    push();
    wait_record();
    if (channel == "r" ? !u_mem.inj_r_fired : !u_mem.inj_b_fired) begin
      $fatal(1, "bus error: the job ended before the chosen burst was issued");
    end
    check_failure("bus error", ResBusError, channel == "r" ? u_mem.inj_r_addr[31:0] : u_mem.inj_b_addr[31:0]);
    rerun_after_failure("bus error");
  endtask

  // Wait for a write burst half way down a level's flow, then abort
  task automatic abort_mid_level(string stage, logic [31:0] ctrl, int expect_err);
    /* verilator no_inline_task */
    int unsigned     level;
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    longint unsigned abort_cycle;
    if (stage == "pyr") begin
      if (PYR_LEVELS < 2) $fatal(1, "test: the build has no pyramid pass");
      new_region(desc, 1, start, stride, rows, row_bytes);
    end else begin
      level = stage.substr(1, stage.len() - 1).atoi();
      if (level >= PYR_LEVELS) $fatal(1, "test: level %0d is not in the build", level);
      flow_region(desc, level, start, stride, rows, row_bytes);
    end
    u_mem.inj_b_resp = 2'b00;
    u_mem.inj_b_lo   = 33'(start);
    u_mem.inj_b_hi   = 33'(start + stride * rows);
    u_mem.inj_b_nth  = (rows / 2) * bursts_per_row(row_bytes) + 1;
    u_mem.inj_b_on   = 1'b1;
    u_mem.inj_b_arm++;
    clocks(2);

    set_windows(desc, 1'b0);
    write_desc(desc);
    push();
    while (!u_mem.inj_b_fired) @(posedge clk);
    reg_write(RegCtrl, ctrl, expect_err);

    // The cycle comes from the APB monitor, because u_mem.cycle has already
    // moved one cycle past the PREADY cycle when the write returns
    abort_cycle          = ctrl_access_cycle;
    u_mem.quiet_from_ext = abort_cycle + u_mem.quiet_slack;
    $display("abort: written in cycle %0d", abort_cycle);
  endtask

  task automatic test_abort();
    /* verilator no_inline_task */
    string           stage;
    string           variant;
    logic            busy;
    logic            hold;
    int              queued;
    int              records;
    load_case();
    if (!$value$plusargs("abort_stage=%s", stage)) stage = "l0";
    if (!$value$plusargs("variant=%s", variant)) variant = "plain";

    if (variant == "push_in_latch") begin
      // abort and push in one write: the push meets the failure latch
      abort_mid_level(stage, CtrlAbort | CtrlPush, ExpectError);
      reg_expect(RegSticky, 32'h2, 32'h3, "push in the latch cycle");
      check_failure("abort", ResAborted, 32'h0);
    end else begin
      abort_mid_level(stage, CtrlAbort, ExpectOkay);
      read_status(busy, hold, queued, records);
      if (variant != "plain" && (!busy || !hold)) begin
        $fatal(1, "abort: STATUS busy %0b hold %0b right after the abort, the drain cannot be tested", busy, hold);
      end
      if (variant == "push_in_drain") begin
        push(ExpectError);
        reg_expect(RegSticky, 32'h2, 32'h3, "push in drain");
        reg_write(RegSticky, 32'h2);
        read_status(busy, hold, queued, records);
        if (!busy) $fatal(1, "abort: the drain ended before the push could be checked");
        if (queued != 0) $fatal(1, "abort: the refused push left %0d queued descriptors", queued);
        check_failure("abort", ResAborted, 32'h0);
      end else if (variant == "clear_in_drain") begin
        reg_write(RegCtrl, CtrlClear);
        read_status(busy, hold, queued, records);
        if (!busy) $fatal(1, "abort: the drain ended before the clear could be checked");
        if (!hold) $fatal(1, "abort: a clear during the drain ended the hold before the record");
        check_failure("abort", ResAborted, 32'h0, 1'b1);
      end else begin
        check_failure("abort", ResAborted, 32'h0);
      end
    end
    rerun_after_failure("abort");
  endtask

  task automatic test_abort_idle();
    /* verilator no_inline_task */
    load_case();
    reg_write(RegCtrl, CtrlAbort);
    clocks(4);
    expect_status(1'b0, 1'b0, 0, 0, "abort while idle");
    reg_expect(RegIrqStatus, 32'h0, 32'h7, "abort while idle");
    reg_expect(RegCplInfo, 32'h0, 32'hffff_ffff, "abort while idle");
    if (u_mem.handshakes != 0) $fatal(1, "abort while idle: bus traffic without a job");
    run_job("job after the idle abort");
  endtask

  // ===========================================================================
  // Tests: queue, completion FIFO and interrupts
  // ===========================================================================

  function automatic desc_t with_tag(desc_t d, int unsigned tag);
    desc_t t;
    t        = d;
    t[DTag]  = (d[DTag] & 32'hffff_0000) | (tag & 32'hffff);
    return t;
  endfunction

  // Six pushes: one job active, four queued, the sixth refused
  task automatic test_queue_full();
    /* verilator no_inline_task */
    logic busy;
    logic hold;
    int   queued;
    int   records;
    load_case();
    set_windows(desc, 1'b0);
    for (int k = 0; k < 5; k++) begin
      write_desc(with_tag(desc, 16'h100 + k));
      push();
    end
    read_status(busy, hold, queued, records);
    if (!busy || queued != 4 || records != 0) begin
      $fatal(1, "queue full: STATUS busy %0b queued %0d records %0d after five pushes (first job too short?)",
             busy, queued, records);
    end
    write_desc(with_tag(desc, 16'h1ff));
    push(ExpectError);
    reg_expect(RegSticky, 32'h1, 32'h3, "queue full");
    read_status(busy, hold, queued, records);
    if (queued != 4 || hold) $fatal(1, "queue full: STATUS queued %0d hold %0b after the refused push", queued, hold);
    reg_write(RegSticky, 32'h1);
    reg_expect(RegSticky, 32'h0, 32'h3, "queue full");

    // five records fill the FIFO
    do begin
      clocks(64);
      read_status(busy, hold, queued, records);
    end while (busy || queued != 0);
    expect_status(1'b0, 1'b0, 0, 5, "queue full");
    for (int k = 0; k < 5; k++) expect_record(16'h100 + k, ResDone, 32'h0, $sformatf("queue full job %0d", k));
    expect_status(1'b0, 1'b0, 0, 0, "queue full");
    reg_write(RegCplPop, 32'h0);
    reg_expect(RegCplInfo, 32'h0, 32'hffff_ffff, "pop of an empty FIFO");
    reg_expect(RegCplAddr, 32'h0, 32'hffff_ffff, "pop of an empty FIFO");
    reg_expect(RegCplCycles, 32'h0, 32'hffff_ffff, "pop of an empty FIFO");
    compare_expected("queue full");
  endtask

  // Five unpopped records hold the sixth job in the queue
  task automatic test_cpl_fifo_full();
    /* verilator no_inline_task */
    logic            busy;
    logic            hold;
    int              queued;
    int              records;
    longint unsigned handshakes;
    load_case();
    set_windows(desc, 1'b0);
    for (int k = 0; k < 5; k++) begin
      write_desc(with_tag(desc, 16'h200 + k));
      push();
      wait_record_count(k + 1);
    end
    write_desc(with_tag(desc, 16'h205));
    push();
    handshakes = u_mem.handshakes;
    clocks(2000);
    expect_status(1'b0, 1'b0, 1, 5, "completion FIFO full");
    if (u_mem.handshakes != handshakes) $fatal(1, "completion FIFO full: a job started with five records");

    reg_write(RegCplPop, 32'h0);
    wait_record_count(5);
    for (int k = 1; k < 6; k++) expect_record(16'h200 + k, ResDone, 32'h0, $sformatf("fifo job %0d", k));
    expect_status(1'b0, 1'b0, 0, 0, "completion FIFO full");
    compare_expected("completion FIFO full");
  endtask

  task automatic wait_record_count(int count);
    /* verilator no_inline_task */
    logic busy;
    logic hold;
    int   queued;
    int   records;
    do begin
      clocks(32);
      read_status(busy, hold, queued, records);
    end while (records < count || busy);
  endtask

  task automatic expect_irq(logic level, string what);
    /* verilator no_inline_task */
    clocks(2);
    if (irq !== level) $fatal(1, "interrupt: irq_o is %0b, expected %0b (%s)", irq, level, what);
  endtask

  task automatic test_interrupts();
    /* verilator no_inline_task */
    desc_t bad;
    load_case();
    reg_expect(RegIrqEnable, 32'h0, 32'hffff_ffff, "IRQ_ENABLE after reset");

    // done, masked
    run_job_keep_irq("done, masked");
    reg_expect(RegIrqStatus, 32'h1, 32'h7, "done");
    expect_irq(1'b0, "done cause with the enable clear");
    reg_write(RegIrqEnable, 32'h6);
    reg_expect(RegIrqEnable, 32'h6, 32'h7, "IRQ_ENABLE readback");
    expect_irq(1'b0, "done cause masked");
    u_apb.apb_write(RegIrqEnable, 32'h1, 4'h0, ExpectOkay);
    reg_expect(RegIrqEnable, 32'h6, 32'h7, "IRQ_ENABLE with no strobes");
    reg_write(RegIrqEnable, 32'h1);
    expect_irq(1'b1, "done cause enabled");

    // W1C
    reg_write(RegIrqStatus, 32'h6);
    expect_irq(1'b1, "clearing other causes");
    reg_write(RegIrqStatus, 32'h1);
    expect_irq(1'b0, "done cause cleared");
    reg_expect(RegIrqStatus, 32'h0, 32'h7, "done cleared");

    // error cause from an invalid descriptor
    bad = desc;
    bad[DFlowBase] = bad[DFlowBase] | 32'h8;
    reg_write(RegIrqEnable, 32'h2);
    write_desc(bad);
    push();
    wait_record();
    expect_irq(1'b1, "error cause");
    reg_expect(RegIrqStatus, 32'h2, 32'h7, "error cause");
    pop_record();
    if (int'(cpl_info[18:16]) != ResInvalid) $fatal(1, "interrupt: the broken descriptor ended %0d", cpl_info[18:16]);
    reg_write(RegCtrl, CtrlClear);
    reg_write(RegIrqStatus, 32'h2);
    expect_irq(1'b0, "error cause cleared");

    // abort cause
    reg_write(RegIrqEnable, 32'h4);
    set_windows(desc, 1'b0);
    write_desc(desc);
    push();
    clocks(200);
    reg_write(RegCtrl, CtrlAbort);
    wait_record();
    expect_irq(1'b1, "abort cause");
    reg_expect(RegIrqStatus, 32'h4, 32'h7, "abort cause");
    pop_record();
    if (int'(cpl_info[18:16]) != ResAborted) $fatal(1, "interrupt: the aborted job ended %0d", cpl_info[18:16]);
    reg_write(RegIrqEnable, 32'h0);
    expect_irq(1'b0, "abort cause masked");
    reg_write(RegIrqStatus, 32'h4);
    reg_write(RegCtrl, CtrlClear);
    expect_status(1'b0, 1'b0, 0, 0, "interrupts");
  endtask

  task automatic run_job_keep_irq(string what);
    /* verilator no_inline_task */
    set_windows(desc, 1'b0);
    write_desc(desc);
    push();
    wait_record();
    expect_record(desc[DTag][15:0], ResDone, 32'h0, what);
  endtask

  // Staging writes during a job touch only later pushes
  task automatic test_staging_during_job();
    /* verilator no_inline_task */
    desc_t           second;
    desc_t           first;
    logic            busy;
    logic            hold;
    int              queued;
    int              records;
    longint unsigned move;
    load_case();
    first = desc;
    second = with_tag(desc, 16'h0abc);
    move = r16(longint'(desc[DFlowStride]) * desc_height(desc)) + 32'h1_0000;
    second[DFlowBase] = 32'(longint'(desc[DFlowBase]) + move);
    if (!desc_valid(second)) $fatal(1, "test: the moved flow buffer does not fit below 2^32");

    set_windows(first, 1'b0);
    set_windows(second, 1'b1);
    write_desc(first);
    push();
    write_desc(second);
    read_status(busy, hold, queued, records);
    if (!busy) $fatal(1, "staging: the job ended before the staging writes");
    wait_record();
    expect_record(first[DTag][15:0], ResDone, 32'h0, "first job");
    compare_expected("first job");
    for (longint unsigned row = 0; row < desc_height(desc); row++) begin
      for (longint unsigned col = 0; col < 4 * desc_width(desc); col++) begin
        if (u_mem.word_exists(33'(longint'(second[DFlowBase]) + row * second[DFlowStride] + col))) begin
          $fatal(1, "staging: the first job wrote into the second job's flow buffer");
        end
      end
    end

    // same flow at the moved buffer
    push();
    wait_record();
    expect_record(second[DTag][15:0], ResDone, 32'h0, "second job");
    relocate_expected_flow(first, second);
    compare_expected("second job");
  endtask

  // Only the flow moves, so the pyramid expectation is dropped
  function automatic void relocate_expected_flow(desc_t from, desc_t to);
    logic [7:0]      moved[bit [32:0]];
    logic [32:0]     addr;
    longint unsigned offset;
    foreach (expect_word[word]) begin
      for (int k = 0; k < AxiStrbW; k++) begin
        if (!expect_mask[word][k]) continue;
        addr   = {word, 4'(k)};
        offset = longint'(addr) - longint'(from[DFlowBase]);
        if (addr >= 33'(from[DFlowBase]) && offset < longint'(from[DFlowStride]) * desc_height(from)) begin
          moved[33'(longint'(to[DFlowBase]) + offset)] = expect_word[word][8*k+:8];
        end
      end
    end
    expect_word.delete();
    expect_mask.delete();
    foreach (moved[a]) expect_put(a, moved[a]);
    desc = to;
  endfunction

  // Done, invalid and a dropped push in one queue
  task automatic test_back_to_back();
    /* verilator no_inline_task */
    desc_t bad;
    desc_t late;
    load_case();
    bad = with_tag(desc, 16'h0bad);
    foreach (BaseFields[i]) bad[BaseFields[i]] = bad[BaseFields[i]] ^ 32'h4000_0000;
    bad[DFlowBase] = bad[DFlowBase] + 32'h8;
    late           = with_tag(desc, 16'h0a7e);

    set_windows(desc, 1'b0);
    write_desc(desc);
    push();
    write_desc(bad);
    push();
    write_desc(late);
    push();
    wait_record_count(2);
    clocks(4000);
    expect_status(1'b0, 1'b1, 0, 2, "done then invalid");
    expect_record(desc[DTag][15:0], ResDone, 32'h0, "done job");
    expect_record(16'h0bad, ResInvalid, 32'h0, "invalid job");
    reg_write(RegIrqStatus, 32'h7);
    compare_expected("done job");

    // invalid first, then the queued valid job is dropped
    reg_write(RegCtrl, CtrlClear);
    write_desc(bad);
    push();
    write_desc(late);
    push(ExpectAny);
    wait_record_count(1);
    clocks(4000);
    expect_status(1'b0, 1'b1, 0, 1, "invalid then done");
    expect_record(16'h0bad, ResInvalid, 32'h0, "invalid job");
    reg_write(RegCtrl, CtrlClear);
    reg_write(RegSticky, 32'h3);
    reg_write(RegIrqStatus, 32'h7);

    poison_expected();
    desc = late;
    run_job("job after the invalid ones");
  endtask

  // Reset with bursts outstanding, an APB read in the first cycle after it
  task automatic test_reset_mid_traffic();
    /* verilator no_inline_task */
    logic [31:0] data;
    load_case();
    set_windows(desc, 1'b0);
    write_desc(desc);
    push();
    while (u_mem.outstanding_reads() < 2 || u_mem.outstanding_writes() < 1) begin
      @(posedge clk);
      if (u_mem.cycle - push_cycle > max_cycles / 2) $fatal(1, "reset: the job never had reads and writes outstanding");
    end
    $display("reset: %0d reads and %0d writes outstanding at cycle %0d", u_mem.outstanding_reads(),
             u_mem.outstanding_writes(), u_mem.cycle);
    reset_dut(5);
    reg_read(RegId, data);
    if (data !== IdValue) $fatal(1, "reset: ID reads 0x%08h in the first access after reset", data);
    expect_status(1'b0, 1'b0, 0, 0, "after reset");
    reg_expect(RegCplInfo, 32'h0, 32'hffff_ffff, "after reset");
    reg_expect(RegIrqStatus, 32'h0, 32'h7, "after reset");
    reg_expect(RegIrqEnable, 32'h0, 32'hffff_ffff, "after reset");
    for (int i = 0; i < NumStaging; i++) reg_expect(RegStaging + 12'(4 * i), 32'h0, 32'hffff_ffff, "staging after reset");
    stats_mark();
    clocks(200);
    if (u_mem.valid_cycles != stat_valid_cycles) $fatal(1, "reset: bus traffic after reset without a job");
    poison_expected();
    run_job("job after reset");
  endtask

  // Reset during a chosen pass kind, found by the nth burst of its stream
  task automatic test_reset_in_pass();
    /* verilator no_inline_task */
    string           stage;
    int unsigned     level;
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    logic [31:0]     data;
    bit              on_write;
    load_case();
    if (!$value$plusargs("reset_stage=%s", stage)) $fatal(1, "test: +reset_stage=pyr|first|later is missing");
    if (!$value$plusargs("reset_level=%d", level)) level = 0;
    if (level >= PYR_LEVELS) $fatal(1, "test: level %0d is not in the build", level);
    on_write = 1'b0;
    if (stage == "pyr") begin
      if (PYR_LEVELS < 2) $fatal(1, "test: the build has no pyramid pass");
      new_region(desc, 1, start, stride, rows, row_bytes);
      on_write = 1'b1;
    end else if (stage == "first") begin
      i1_region(desc, level, start, stride, rows, row_bytes);
    end else if (stage == "later") begin
      if (level_iters(desc, level) <= NUM_STAGES) $fatal(1, "test: level %0d has no later pass", level);
      flow_region(desc, level, start, stride, rows, row_bytes);
    end else begin
      $fatal(1, "test: unknown reset stage '%s'", stage);
    end

    // OKAY responses only count the bursts of the stream
    if (on_write) begin
      u_mem.inj_b_resp = 2'b00;
      u_mem.inj_b_lo   = 33'(start);
      u_mem.inj_b_hi   = 33'(start + stride * rows);
      u_mem.inj_b_nth  = int'(region_bursts(start, stride, rows / 2, row_bytes)) + 1;
      u_mem.inj_b_on   = 1'b1;
      u_mem.inj_b_arm++;
    end else begin
      u_mem.inj_r_resp = 2'b00;
      u_mem.inj_r_lo   = 33'(start);
      u_mem.inj_r_hi   = 33'(start + stride * rows);
      u_mem.inj_r_nth  = int'(region_bursts(start, stride, rows / 2, row_bytes)) + 1;
      u_mem.inj_r_ids  = 'b001;
      u_mem.inj_r_on   = 1'b1;
      u_mem.inj_r_arm++;
    end
    clocks(2);

    set_windows(desc, 1'b0);
    write_desc(desc);
    push();
    while (on_write ? !u_mem.inj_b_fired : !u_mem.inj_r_fired) @(posedge clk);
    while (u_mem.outstanding_reads() + u_mem.outstanding_writes() == 0) @(posedge clk);
    $display("reset: %s pass%s, %0d reads and %0d writes outstanding at cycle %0d", stage,
             stage == "pyr" ? "" : $sformatf(" of level %0d", level), u_mem.outstanding_reads(),
             u_mem.outstanding_writes(), u_mem.cycle);
    u_mem.inj_r_on = 1'b0;
    u_mem.inj_b_on = 1'b0;
    reset_dut(5);

    // APB access in the first cycle after reset
    reg_read(RegId, data);
    if (data !== IdValue) $fatal(1, "reset: ID reads 0x%08h in the first access after reset", data);
    if (arvalid || awvalid || wvalid) $fatal(1, "reset: a VALID is high right after reset");
    expect_status(1'b0, 1'b0, 0, 0, "after reset");
    reg_expect(RegSticky, 32'h0, 32'h3, "after reset");
    reg_expect(RegCplInfo, 32'h0, 32'hffff_ffff, "after reset");
    reg_expect(RegCplAddr, 32'h0, 32'hffff_ffff, "after reset");
    reg_expect(RegCplCycles, 32'h0, 32'hffff_ffff, "after reset");
    reg_expect(RegIrqStatus, 32'h0, 32'h7, "after reset");
    reg_expect(RegIrqEnable, 32'h0, 32'hffff_ffff, "after reset");
    if (irq !== 1'b0) $fatal(1, "reset: irq_o is %0b after reset", irq);
    for (int i = 0; i < NumStaging; i++) reg_expect(RegStaging + 12'(4 * i), 32'h0, 32'hffff_ffff, "staging after reset");
    stats_mark();
    clocks(200);
    if (u_mem.valid_cycles != stat_valid_cycles) $fatal(1, "reset: bus traffic after reset without a job");

    // the next job's first address handshake is taken and the job is correct
    poison_expected();
    run_job("job after reset");
  endtask

  // ===========================================================================
  // Tests: one-cycle resets
  // ===========================================================================

  localparam int OneCycleResets = 12;

  typedef struct {
    longint unsigned offset;
    int              kind;
    int              level;
  } busy_cycle_t;

  // Cycles of the reference run with read and write bursts outstanding, and
  // the bursts and pass of the last reset cycle, seen at the falling edge
  bit          busy_record  = 1'b0;
  busy_cycle_t busy_cycles[$];
  int unsigned reset_reads  = 0;
  int unsigned reset_writes = 0;
  int          reset_kind   = PassUnknown;
  int          reset_level  = -1;

  always @(negedge clk) begin : busy_monitor
    busy_cycle_t entry;
    if (!rst_n) begin
      reset_reads  = u_mem.outstanding_reads();
      reset_writes = u_mem.outstanding_writes();
      reset_kind   = passes.size() != 0 ? passes[$].kind : PassUnknown;
      reset_level  = passes.size() != 0 ? passes[$].level : -1;
    end else if (busy_record && passes.size() != 0 && u_mem.outstanding_reads() != 0 &&
                 u_mem.outstanding_writes() != 0) begin
      entry.offset = u_mem.cycle - push_cycle;
      entry.kind   = passes[$].kind;
      entry.level  = passes[$].level;
      busy_cycles.push_back(entry);
    end
  end

  logic [31:0] reset_rng = 32'h1;

  function automatic int unsigned reset_random(int unsigned bound);
    reset_rng = reset_rng ^ (reset_rng << 13);
    reset_rng = reset_rng ^ (reset_rng >> 17);
    reset_rng = reset_rng ^ (reset_rng << 5);
    return bound == 0 ? 0 : reset_rng % bound;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      PassPyramid: return "pyramid pass";
      PassFirst:   return "first pass";
      PassLater:   return "later pass";
      default:     return "no pass";
    endcase
  endfunction

  // Reset of one cycle, an ID read from the first cycle after it with PREADY
  // in the third, and the block idle
  task automatic reset_one_cycle(string what);
    /* verilator no_inline_task */
    logic [31:0] data;
    reset_dut(1);
    reg_read(RegId, data);
    if (data !== IdValue) $fatal(1, "%s: ID reads 0x%08h in the first access after reset", what, data);
    if (apb_setup_cycle != reset_end_cycle || apb_first_cycle + apb_waits != reset_end_cycle + 2) begin
      $fatal(1, "%s: first cycle after reset %0d, APB setup in cycle %0d and PREADY in cycle %0d", what,
             reset_end_cycle, apb_setup_cycle, apb_first_cycle + apb_waits);
    end
    if (arvalid || awvalid || wvalid) $fatal(1, "%s: a VALID is high right after reset", what);
    expect_status(1'b0, 1'b0, 0, 0, what);
  endtask

  // Resets of one cycle at points drawn from a named seed. A reference run
  // after a reset while idle records the cycles with read and write bursts
  // outstanding. Every later run starts the same way after its reset, so the
  // bus model, seeded again by the reset, repeats the reference run, and
  // each reset is placed on one of those cycles. The pass kind is taken in
  // turn, the level and the cycle at random, and a reset is counted in the
  // pass it falls in. A checked job follows.
  task automatic test_reset_one_cycle();
    /* verilator no_inline_task */
    string           seed_name;
    int              kinds[$];
    int              levels[$];
    int              hits[3];
    int              kind;
    int              level;
    longint unsigned offsets[$];
    longint unsigned offset;
    load_case();
    pass_watch = 1'b1;
    if (!$value$plusargs("reset_seed=%s", seed_name)) $fatal(1, "test: +reset_seed=<name> is missing");
    reset_rng = name_hash(seed_name);
    if (reset_rng == 0) reset_rng = 32'h1;

    reset_one_cycle("reset before the reference run");
    busy_cycles.delete();
    busy_record = 1'b1;
    run_job("reference run");
    busy_record = 1'b0;

    // Pass kinds of the job, each with its busy cycles
    if (PYR_LEVELS > 1) kinds.push_back(PassPyramid);
    kinds.push_back(PassFirst);
    for (int l = 0; l < int'(PYR_LEVELS); l++) begin
      if (level_iters(desc, l) > NUM_STAGES) begin
        kinds.push_back(PassLater);
        break;
      end
    end
    if (kinds[$] != PassLater) $fatal(1, "test: the case has no later pass");
    foreach (kinds[k]) begin
      if (busy_cycles.find_first_index(entry) with (entry.kind == kinds[k]).size() == 0) begin
        $fatal(1, "reset: no cycle of a %s in the reference run has read and write bursts outstanding",
               kind_name(kinds[k]));
      end
    end
    $display("reset: %0d cycles of the reference run with read and write bursts outstanding", busy_cycles.size());
    foreach (hits[k]) hits[k] = 0;
    reset_one_cycle("reset after the reference run");

    for (int point = 0; point < OneCycleResets; point++) begin
      kind = kinds[point % kinds.size()];
      levels.delete();
      for (int l = 0; l < int'(PYR_LEVELS); l++) begin
        if (busy_cycles.find_first_index(entry) with (entry.kind == kind && entry.level == l).size() != 0) begin
          levels.push_back(l);
        end
      end
      level   = levels[reset_random(levels.size())];
      offsets.delete();
      foreach (busy_cycles[i]) begin
        if (busy_cycles[i].kind == kind && busy_cycles[i].level == level) offsets.push_back(busy_cycles[i].offset);
      end
      offset = offsets[reset_random(offsets.size())];

      set_windows(desc, 1'b0);
      write_desc(desc);
      watch_start(desc);
      push();
      while (u_mem.cycle + 1 < push_cycle + offset) @(posedge clk);
      watch_on = 1'b0;
      reset_one_cycle($sformatf("reset %0d", point));

      $display("reset %0d: %s, %0d cycles after the push, %0d reads and %0d writes outstanding", point,
               pass_name(reset_kind, reset_level), offset, reset_reads, reset_writes);
      if (reset_reads == 0 || reset_writes == 0) begin
        $fatal(1, "reset %0d: the run did not repeat the reference run, whose %s had reads and writes outstanding %0d cycles after the push",
               point, pass_name(kind, level), offset);
      end
      hits[reset_kind]++;
    end

    $display("reset: %0d in the pyramid pass, %0d in first passes and %0d in later passes", hits[PassPyramid],
             hits[PassFirst], hits[PassLater]);
    foreach (kinds[k]) if (hits[kinds[k]] == 0) $fatal(1, "reset: no reset fell in a %s", kind_name(kinds[k]));
    poison_expected();
    run_job("job after the one-cycle resets");
  endtask

  // ===========================================================================
  // Tests: single-cycle races, placed by cycle after reset
  // ===========================================================================

  // Cycle numbers of the APB writes and of the irq_o rise, as seen at the
  // clock edge that ends the cycle. A write is placed by the cycle it acts
  // in, the access cycle with PREADY high.
  longint unsigned ctrl_access_cycle = 0;
  longint unsigned irq_write_cycle   = 0;
  longint unsigned irq_rise_cycle    = 0;
  bit              irq_rise_armed    = 1'b0;

  always @(posedge clk) begin
    // A write acts in its access cycle with PREADY high
    if (rst_n && psel && penable && pready && pwrite && paddr == RegCtrl) ctrl_access_cycle = u_mem.cycle;
    if (rst_n && psel && penable && pready && pwrite && paddr == RegIrqStatus) irq_write_cycle = u_mem.cycle;
    if (irq_rise_armed && irq === 1'b1) begin
      irq_rise_cycle = u_mem.cycle;
      irq_rise_armed = 1'b0;
    end
  end

  task automatic wait_irq_rise();
    /* verilator no_inline_task */
    while (irq_rise_armed) @(posedge clk);
  endtask

  // Arm the rise detector once a W1C has taken irq_o low
  task automatic rearm_irq_rise(string what);
    /* verilator no_inline_task */
    repeat (8) begin
      if (irq === 1'b0) break;
      @(posedge clk);
    end
    if (irq !== 1'b0) $fatal(1, "%s: irq_o stays high after the W1C", what);
    irq_rise_armed = 1'b1;
  endtask

  longint unsigned access_lag = 0;

  // Start an APB write so that its access phase falls in cycle target
  task automatic write_at(logic [11:0] addr, logic [31:0] data, longint unsigned target, int expect_err,
                          string what);
    /* verilator no_inline_task */
    longint unsigned seen;
    if (u_mem.cycle + access_lag > target) $fatal(1, "%s: cycle %0d is already past", what, target);
    while (u_mem.cycle + access_lag < target) @(posedge clk);
    u_apb.apb_write(addr, data, 4'hf, expect_err);
    seen = addr == RegCtrl ? ctrl_access_cycle : irq_write_cycle;
    if (seen != target) $fatal(1, "%s: the access phase fell in cycle %0d, not %0d", what, seen, target);
  endtask

  // Push from idle after a fresh reset. The job starts in the cycle after the
  // access phase, so its completion cycle is that phase plus CPL_CYCLES.
  task automatic race_start(logic [15:0] tag, output longint unsigned push_access);
    /* verilator no_inline_task */
    longint unsigned called;
    reset_dut(4);
    clocks(2);
    reg_write(RegIrqEnable, 32'h1);
    set_windows(desc, 1'b0);
    write_desc(with_tag(desc, tag));
    irq_rise_armed = 1'b1;
    called         = u_mem.cycle;
    push();
    push_access    = ctrl_access_cycle;
    access_lag     = push_access - called;
  endtask

  // Five jobs, the last four queued, and a push at offset from the first
  // push; irq_o rises and CPL_CYCLES of the first two jobs come back
  // relative to the first push
  task automatic push_race_run(longint unsigned offset, bit act, output longint unsigned rise[2],
                               output logic [31:0] cycles[2], output bit accepted);
    /* verilator no_inline_task */
    longint unsigned push_access;
    logic            busy;
    logic            hold;
    int              queued;
    int              records;
    race_start(16'h100, push_access);
    for (int k = 1; k < 5; k++) begin
      reg_write(RegStaging + 12'(4 * DTag), (desc[DTag] & 32'hffff_0000) | 32'(16'h100 + k));
      push();
    end
    read_status(busy, hold, queued, records);
    if (!busy || queued != 4) $fatal(1, "push race: STATUS busy %0b queued %0d after five pushes", busy, queued);
    reg_write(RegStaging + 12'(4 * DTag), (desc[DTag] & 32'hffff_0000) | 32'h1ff);

    accepted = 1'b0;
    if (act) begin
      write_at(RegCtrl, CtrlPush, push_access + offset, ExpectAny, "push race");
      accepted = !u_apb.last_error;
      if (accepted) open_jobs();
    end

    wait_irq_rise();
    rise[0] = irq_rise_cycle - push_access;
    reg_write(RegIrqStatus, 32'h1);
    rearm_irq_rise("push race");
    expect_record(16'h100, ResDone, 32'h0, "push race job 0");
    cycles[0] = cpl_cycles;
    wait_irq_rise();
    rise[1] = irq_rise_cycle - push_access;
    expect_record(16'h101, ResDone, 32'h0, "push race job 1");
    cycles[1] = cpl_cycles;

    wait_record_count(accepted ? 4 : 3);
    clocks(200);
    for (int k = 2; k < 5; k++) expect_record(16'h100 + k, ResDone, 32'h0, $sformatf("push race job %0d", k));
    if (accepted) expect_record(16'h1ff, ResDone, 32'h0, "push race, pushed job");
    expect_status(1'b0, 1'b0, 0, 0, "push race");
    reg_expect(RegSticky, act && !accepted ? 32'h1 : 32'h0, 32'h3, "push race");
    reg_write(RegSticky, 32'h3);
  endtask

  // A push in the cycle a job starts with four queued is accepted
  task automatic test_push_at_start();
    /* verilator no_inline_task */
    longint unsigned rise[2];
    longint unsigned seen_rise[2];
    logic [31:0]     cycles[2];
    logic [31:0]     seen_cycles[2];
    longint unsigned irq_delay;
    longint unsigned second_start;
    bit              accepted;
    string           verdict;
    load_case();

    // reference: irq_o delay from the first completion cycle, and the start
    // of the second job from its own irq_o rise and CPL_CYCLES
    push_race_run(0, 1'b0, rise, cycles, accepted);
    irq_delay = rise[0] - cycles[0];
    if (irq_delay < 1 || irq_delay > 2) begin
      $fatal(1, "push race: irq_o rises %0d cycles after the completion cycle, the datasheet gives one",
             irq_delay);
    end
    second_start = rise[1] - irq_delay - cycles[1] + 1;
    $display("push race: first job %0d cycles, second %0d cycles, second start %0d cycles after the first push, irq_o %0d after completion",
             cycles[0], cycles[1], second_start, irq_delay);

    for (int delta = -1; delta <= 1; delta++) begin
      push_race_run(second_start + longint'(delta), 1'b1, seen_rise, seen_cycles, accepted);
      verdict = accepted ? "accepted" : "refused";
      $display("push race: push %0d cycles from the second start %s", delta, verdict);
      if (seen_cycles != cycles || seen_rise != rise) $fatal(1, "push race: the jobs ran differently from the reference run");
      if (accepted != (delta >= 0)) begin
        $fatal(1, "push race: a push %0d cycles from the start of a job with four queued was %s, expected %s",
               delta, accepted ? "accepted" : "refused", delta >= 0 ? "accepted" : "refused");
      end
    end
    compare_expected("push race");
  endtask

  // A W1C of IRQ_STATUS.DONE in the cycle the job sets it leaves it set
  task automatic test_irq_set_clear();
    /* verilator no_inline_task */
    longint unsigned push_access;
    longint unsigned irq_delay;
    logic [31:0]     cycles;
    logic [31:0]     data;
    load_case();
    race_start(desc[DTag][15:0], push_access);
    wait_irq_rise();
    expect_record(desc[DTag][15:0], ResDone, 32'h0, "irq reference");
    cycles    = cpl_cycles;
    irq_delay = irq_rise_cycle - (push_access + cycles);
    if (irq_delay < 1 || irq_delay > 2) begin
      $fatal(1, "irq race: irq_o rises %0d cycles after the completion cycle, the datasheet gives one", irq_delay);
    end

    for (int delta = -1; delta <= 1; delta++) begin
      race_start(desc[DTag][15:0], push_access);
      write_at(RegIrqStatus, 32'h1, push_access + cycles + longint'(delta), ExpectOkay, "irq race");
      wait_record();
      clocks(4);
      expect_record(desc[DTag][15:0], ResDone, 32'h0, "irq race");
      if (cpl_cycles != cycles) $fatal(1, "irq race: the job ran %0d cycles, the reference %0d", cpl_cycles, cycles);
      reg_read(RegIrqStatus, data);
      $display("irq race: W1C %0d cycles from the completion cycle leaves IRQ_STATUS 0x%0h, irq_o %0b", delta,
               data[2:0], irq);
      if (data[0] != (delta <= 0) || irq !== (delta <= 0)) begin
        $fatal(1, "irq race: W1C %0d cycles from the set cycle leaves DONE %0b irq_o %0b, expected %0b", delta,
               data[0], irq, delta <= 0);
      end
    end
    compare_expected("irq race");
  endtask

  // ===========================================================================
  // Tests: registers
  // ===========================================================================

  function automatic logic [31:0] staging_mask(int index);
    case (index)
      DAlpha2: return 32'h00ff_ffff;
      DIters:  return 32'h7f7f_7f7f;
      DTag:    return 32'h0001_ffff;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  int map_errors;

  task automatic map_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, int expect_err,
                            string what);
    /* verilator no_inline_task */
    logic [31:0] data;
    reg_read(addr, data, ExpectAny);
    if ((data & mask) !== (value & mask) || (expect_err != ExpectAny && u_apb.last_error != expect_err)) begin
      map_errors++;
      $display("map: %s at 0x%03h reads 0x%08h PSLVERR %0b, expected 0x%08h under mask 0x%08h PSLVERR %0d",
               what, addr, data, u_apb.last_error, value, mask, expect_err);
    end
  endtask

  task automatic map_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, int expect_err, string what);
    /* verilator no_inline_task */
    u_apb.apb_write(addr, data, strb, ExpectAny);
    if (expect_err != ExpectAny && u_apb.last_error != expect_err) begin
      map_errors++;
      $display("map: %s write at 0x%03h gave PSLVERR %0b, expected %0d", what, addr, u_apb.last_error,
               expect_err);
    end
  endtask

  task automatic test_register_map();
    /* verilator no_inline_task */
    logic [11:0] holes[$] = '{12'h01c, 12'h030, 12'h03c, 12'h074, 12'h100, 12'hffc};
    map_errors = 0;
    map_expect(RegId, IdValue, 32'hffff_ffff, ExpectOkay, "ID");
    map_expect(RegConfig, {5'h0, 11'(MAX_WIDTH), 8'h0, 4'(PYR_LEVELS), 4'(NUM_STAGES)}, 32'h07ff_00ff,
               ExpectOkay, "CONFIG");
    map_expect(RegCtrl, 32'h0, 32'hffff_ffff, ExpectOkay, "CTRL");
    map_expect(RegStatus, 32'h0, 32'hff, ExpectOkay, "STATUS");
    map_expect(RegSticky, 32'h0, 32'h3, ExpectOkay, "STICKY");
    map_expect(RegIrqStatus, 32'h0, 32'h7, ExpectOkay, "IRQ_STATUS");
    map_expect(RegIrqEnable, 32'h0, 32'hffff_ffff, ExpectOkay, "IRQ_ENABLE");
    map_expect(RegCplInfo, 32'h0, 32'hffff_ffff, ExpectOkay, "CPL_INFO");
    map_expect(RegCplAddr, 32'h0, 32'hffff_ffff, ExpectOkay, "CPL_ADDR");
    map_expect(RegCplCycles, 32'h0, 32'hffff_ffff, ExpectOkay, "CPL_CYCLES");

    // staging registers with byte strobes
    for (int i = 0; i < NumStaging; i++) begin
      map_write(RegStaging + 12'(4 * i), 32'h1122_3340 + 32'(i << 8), 4'hf, ExpectOkay, "staging");
      map_expect(RegStaging + 12'(4 * i), 32'h1122_3340 + 32'(i << 8), staging_mask(i), ExpectOkay, "staging");
      map_write(RegStaging + 12'(4 * i), 32'haabb_ccdd, 4'b0101, ExpectOkay, "staging");
      map_expect(RegStaging + 12'(4 * i), 32'h11bb_33dd + 32'(i << 8), staging_mask(i), ExpectOkay,
                 "staging after a strobed write");
    end
    map_write(RegIrqEnable, 32'h7, 4'hf, ExpectOkay, "IRQ_ENABLE");
    map_expect(RegIrqEnable, 32'h7, 32'h7, ExpectOkay, "IRQ_ENABLE");
    map_write(RegIrqEnable, 32'h0, 4'h0, ExpectOkay, "IRQ_ENABLE");
    map_expect(RegIrqEnable, 32'h7, 32'h7, ExpectOkay, "IRQ_ENABLE after a write without strobes");
    map_write(RegIrqEnable, 32'h0, 4'hf, ExpectOkay, "IRQ_ENABLE");

    foreach (holes[i]) begin
      map_expect(holes[i], 32'h0, 32'hffff_ffff, ExpectError, "unmapped offset");
      map_write(holes[i], 32'hffff_ffff, 4'hf, ExpectError, "unmapped offset");
    end
    map_write(RegId, 32'h0, 4'hf, ExpectAny, "ID");
    map_expect(RegId, IdValue, 32'hffff_ffff, ExpectOkay, "ID after a write");
    map_write(RegCplPop, 32'h0, 4'hf, ExpectOkay, "CPL_POP");
    map_expect(RegStatus, 32'h0, 32'hff, ExpectOkay, "STATUS after the map test");
    if (u_mem.handshakes != 0) $fatal(1, "map: bus traffic without a job");
    if (map_errors != 0) $fatal(1, "map: %0d register checks failed", map_errors);
  endtask

  // ===========================================================================
  // Tests: cycle-exact races, replayed after reset
  // ===========================================================================

  // Push the job with all causes enabled and return the irq rise after the push
  task automatic sweep_run(int action_offset, logic [31:0] action, int expect_err, output int result,
                           output longint unsigned irq_offset, output bit action_error);
    /* verilator no_inline_task */
    longint unsigned target;
    reset_dut(4);
    clocks(2);
    reg_write(RegIrqEnable, 32'h7);
    set_windows(desc, 1'b0);
    write_desc(desc);

    // The rise detector sees irq_o in every cycle, also during the action's
    // wait state
    irq_rise_armed = 1'b1;
    push();
    action_error = 1'b0;
    if (action_offset >= 0) begin
      // The action acts on push_cycle + action_offset, in the second access
      // cycle of a transfer started at target
      target = push_cycle + longint'(action_offset) - 3;
      if (u_mem.cycle >= target) $fatal(1, "sweep: offset %0d is too early", action_offset);
      while (u_mem.cycle < target) @(posedge clk);
      u_apb.apb_write(RegCtrl, action, 4'hf, expect_err);
      action_error = u_apb.last_error;
    end
    wait_irq_rise();
    irq_offset = irq_rise_cycle - push_cycle;
    wait_record();
    pop_record();
    result = cpl_info[18:16];
  endtask

  task automatic test_abort_at_completion();
    /* verilator no_inline_task */
    int              result;
    longint unsigned irq_offset;
    longint unsigned base_irq;
    bit              unused;
    int              results[int];
    int              first_done;
    load_case();
    sweep_run(-1, 32'h0, ExpectOkay, result, base_irq, unused);
    if (result != ResDone) $fatal(1, "sweep: the reference run ended %0d", result);
    $display("sweep: irq_o rises %0d cycles after the push", base_irq);

    first_done = -1;
    for (int offset = int'(base_irq) - 6; offset <= int'(base_irq) - 1; offset++) begin
      sweep_run(offset, CtrlAbort, ExpectOkay, result, irq_offset, unused);
      results[offset] = result;
      $display("sweep: abort at push + %0d ends %0d, irq at push + %0d", offset, result, irq_offset);
      if (result != ResDone && result != ResAborted) $fatal(1, "sweep: abort gave result %0d", result);
      if (result == ResDone) begin
        if (irq_offset != base_irq) $fatal(1, "sweep: an ignored abort moved the completion");
        if (first_done < 0) first_done = offset;
        reg_expect(RegIrqStatus, 32'h1, 32'h7, "ignored abort");
        expect_status(1'b0, 1'b0, 0, 0, "ignored abort");
      end else if (first_done >= 0) begin
        $fatal(1, "sweep: abort at push + %0d aborted after one at push + %0d was ignored", offset, first_done);
      end
    end
    if (first_done < 0) $fatal(1, "sweep: no abort near the completion was ignored");
    if (results[first_done - 1] != ResAborted) $fatal(1, "sweep: no aborted run just before the completion");

    // completion cycle is the last one before the record shows, one or two
    // cycles ahead of irq_o depending on how the set cycle is read
    if (base_irq - longint'(first_done) > 2 || base_irq - longint'(first_done) < 1) begin
      $fatal(1, "sweep: the first ignored abort is %0d cycles ahead of irq_o, expected 1 or 2",
             base_irq - longint'(first_done));
    end
    $display("sweep: aborts up to push + %0d end the job, from push + %0d they are ignored", first_done - 1,
             first_done);
  endtask

  // ===========================================================================
  // APB response timing
  // ===========================================================================

  // Wait states that every transfer must have, -1 for any number. The
  // monitor ends the run at the first transfer that breaks the rule.
  int              apb_wait_states = -1;
  bit              apb_in_access   = 1'b0;
  int unsigned     apb_waits       = 0;
  longint unsigned apb_setup_cycle = 0;
  longint unsigned apb_first_cycle = 0;
  int unsigned     apb_done_count  = 0;
  logic [31:0]     apb_done_rdata  = '0;
  bit              apb_done_error  = 1'b0;
  longint unsigned reset_end_cycle = 0;
  logic            irq_seen        = 1'b0;
  longint unsigned irq_edge_cycle  = 0;

  initial begin
    if (!$value$plusargs("apb_wait_states=%d", apb_wait_states)) apb_wait_states = -1;
  end

  always @(posedge clk) begin
    if (irq !== irq_seen) irq_edge_cycle = u_mem.cycle;
    irq_seen = irq;

    if (!rst_n) begin
      apb_in_access   = 1'b0;
      reset_end_cycle = u_mem.cycle + 1;
    end else if (psel && !penable) begin
      apb_setup_cycle = u_mem.cycle;
      apb_in_access   = 1'b0;
    end else if (psel && penable) begin
      if (!apb_in_access) begin
        apb_first_cycle = u_mem.cycle;
        apb_waits       = 0;
        apb_in_access   = 1'b1;
      end
      if (pready === 1'b1) begin
        apb_done_rdata = prdata;
        apb_done_error = pslverr;
        apb_done_count++;
        apb_in_access = 1'b0;
        if (apb_wait_states >= 0 && apb_waits != apb_wait_states) begin
          $fatal(1, "apb: the transfer at 0x%03h that started its access phase in cycle %0d had %0d wait states, expected %0d",
                 paddr, apb_first_cycle, apb_waits, apb_wait_states);
        end
      end else begin
        apb_waits++;
        if (apb_wait_states >= 0 && apb_waits > apb_wait_states) begin
          $fatal(1, "apb: PREADY low in access cycle %0d of the transfer at 0x%03h (cycle %0d), expected %0d wait states",
                 apb_waits, paddr, u_mem.cycle, apb_wait_states);
        end
      end
    end
  end

  int access_errors;

  task automatic access_fail(string message);
    /* verilator no_inline_task */
    access_errors++;
    $display("access: %s", message);
  endtask

  // One transfer, with the BFM's result held against the bus in the PREADY cycle
  task automatic access_transfer(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                 int expect_err, output logic [31:0] read_data);
    /* verilator no_inline_task */
    int unsigned count;
    count = apb_done_count;
    read_data = 'x;
    if (write) u_apb.apb_write(addr, data, strb, ExpectAny);
    else u_apb.apb_read(addr, read_data, ExpectAny);
    #1;
    if (apb_done_count != count + 1) $fatal(1, "access: %0d transfers seen on the bus for one at 0x%03h",
                                            apb_done_count - count, addr);
    if (u_apb.last_error !== apb_done_error || (!write && u_apb.last_rdata !== apb_done_rdata)) begin
      $fatal(1, "access: the BFM took PRDATA 0x%08h PSLVERR %0b at 0x%03h, the PREADY cycle held 0x%08h %0b",
             u_apb.last_rdata, u_apb.last_error, addr, apb_done_rdata, apb_done_error);
    end
    if (u_apb.last_waits != apb_waits) begin
      $fatal(1, "access: the BFM counted %0d wait states at 0x%03h, the bus had %0d", u_apb.last_waits, addr,
             apb_waits);
    end
    if (expect_err != ExpectAny && u_apb.last_error != expect_err) begin
      access_fail($sformatf("%s at 0x%03h gave PSLVERR %0b, expected %0d", write ? "write" : "read", addr,
                            u_apb.last_error, expect_err));
    end
  endtask

  task automatic access_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, int expect_err);
    /* verilator no_inline_task */
    logic [31:0] unused;
    access_transfer(1'b1, addr, data, strb, expect_err, unused);
  endtask

  task automatic access_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, int expect_err,
                               string what);
    /* verilator no_inline_task */
    logic [31:0] data;
    access_transfer(1'b0, addr, 32'h0, 4'h0, expect_err, data);
    if ((data & mask) !== (value & mask)) begin
      access_fail($sformatf("%s at 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data,
                            value, mask));
    end
  endtask

  function automatic logic [31:0] lane_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    if (addr <= RegIrqEnable) return 1'b1;
    if (addr >= RegCplInfo && addr <= RegCplPop) return 1'b1;
    return addr >= RegStaging && addr < RegStaging + 12'(4 * NumStaging);
  endfunction

  // Every register at its reset value, the first read in the cycle after reset
  task automatic access_reset_values(string what);
    /* verilator no_inline_task */
    logic [31:0] config_value;
    config_value = {5'h0, 11'(MAX_WIDTH), 8'h0, 4'(PYR_LEVELS), 4'(NUM_STAGES)};
    access_expect(RegId, IdValue, 32'hffff_ffff, ExpectOkay, what);
    if (apb_setup_cycle != reset_end_cycle) begin
      access_fail($sformatf("%s: the first read started in cycle %0d, reset ended in cycle %0d", what,
                            apb_setup_cycle, reset_end_cycle));
    end
    access_expect(RegConfig, config_value, 32'h07ff_00ff, ExpectOkay, what);
    access_expect(RegCtrl, 32'h0, 32'hffff_ffff, ExpectOkay, what);
    access_expect(RegStatus, 32'h0, 32'hff, ExpectOkay, what);
    access_expect(RegSticky, 32'h0, 32'h3, ExpectOkay, what);
    access_expect(RegIrqStatus, 32'h0, 32'h7, ExpectOkay, what);
    access_expect(RegIrqEnable, 32'h0, 32'hffff_ffff, ExpectOkay, what);
    access_expect(RegCplInfo, 32'h0, 32'hffff_ffff, ExpectOkay, what);
    access_expect(RegCplAddr, 32'h0, 32'hffff_ffff, ExpectOkay, what);
    access_expect(RegCplCycles, 32'h0, 32'hffff_ffff, ExpectOkay, what);
    for (int i = 0; i < NumStaging; i++) begin
      access_expect(RegStaging + 12'(4 * i), 32'h0, 32'hffff_ffff, ExpectOkay, what);
    end
    if (irq !== 1'b0) access_fail($sformatf("%s: irq_o is %0b", what, irq));
  endtask

  // Staging registers through every PSTRB pattern, each write read back at once
  task automatic access_staging(output logic [31:0] held[NumStaging]);
    /* verilator no_inline_task */
    logic [11:0] addr;
    logic [31:0] data;
    for (int i = 0; i < NumStaging; i++) begin
      addr    = RegStaging + 12'(4 * i);
      held[i] = {8'(8'h11 * (i + 1)), 8'(8'h20 + i), 8'(8'h40 + i), 8'(8'h60 + i)} & staging_mask(i);
      access_write(addr, held[i], 4'hf, ExpectOkay);
      access_expect(addr, held[i], 32'hffff_ffff, ExpectOkay, "staging");
      for (int strb = 0; strb < 16; strb++) begin
        data    = 32'ha5c3_5a3c ^ {4{8'(strb * 17 + i)}};
        held[i] = lane_merge(held[i], data, 4'(strb)) & staging_mask(i);
        access_write(addr, data, 4'(strb), ExpectOkay);
        access_expect(addr, held[i], 32'hffff_ffff, ExpectOkay, $sformatf("staging after PSTRB 0x%0h", strb));
      end
    end
  endtask

  task automatic access_irq_enable();
    /* verilator no_inline_task */
    access_write(RegIrqEnable, 32'hffff_ffff, 4'h1, ExpectOkay);
    access_expect(RegIrqEnable, 32'h7, 32'h7, ExpectOkay, "IRQ_ENABLE");
    access_write(RegIrqEnable, 32'h0, 4'he, ExpectOkay);
    access_expect(RegIrqEnable, 32'h7, 32'h7, ExpectOkay, "IRQ_ENABLE after a write without lane 0");
    access_write(RegIrqEnable, 32'h5, 4'hf, ExpectOkay);
    access_expect(RegIrqEnable, 32'h5, 32'h7, ExpectOkay, "IRQ_ENABLE");
    access_write(RegIrqEnable, 32'h0, 4'h1, ExpectOkay);
    access_expect(RegIrqEnable, 32'h0, 32'h7, ExpectOkay, "IRQ_ENABLE");
  endtask

  // Read-only registers ignore writes without an error
  task automatic access_read_only();
    /* verilator no_inline_task */
    logic [11:0] fixed[$] = '{RegId, RegConfig, RegStatus, RegCplInfo, RegCplAddr, RegCplCycles};
    logic [31:0] original[$];
    logic [31:0] data;
    foreach (fixed[i]) begin
      access_transfer(1'b0, fixed[i], 32'h0, 4'h0, ExpectOkay, data);
      original.push_back(data);
      access_write(fixed[i], 32'hffff_ffff, 4'hf, ExpectOkay);
      access_expect(fixed[i], original[i], 32'hffff_ffff, ExpectOkay, "read-only register after a write");
    end
    access_write(RegSticky, 32'hffff_ffff, 4'hf, ExpectOkay);
    access_write(RegIrqStatus, 32'hffff_ffff, 4'hf, ExpectOkay);
    access_expect(RegSticky, 32'h0, 32'h3, ExpectOkay, "STICKY after a W1C with nothing set");
    access_expect(RegIrqStatus, 32'h0, 32'h7, ExpectOkay, "IRQ_STATUS after a W1C with nothing set");
    access_expect(RegCtrl, 32'h0, 32'hffff_ffff, ExpectOkay, "CTRL");
    access_transfer(1'b0, RegCplPop, 32'h0, 4'h0, ExpectOkay, data);
  endtask

  // Every word outside the map, then the mapped state left as it was
  task automatic access_unmapped(logic [31:0] held[NumStaging]);
    /* verilator no_inline_task */
    logic [11:0] addr;
    for (int word = 0; word < 1024; word++) begin
      addr = 12'(4 * word);
      if (mapped(addr)) continue;
      access_expect(addr, 32'h0, 32'hffff_ffff, ExpectError, "unmapped offset");
      access_write(addr, 32'hffff_ffff, 4'hf, ExpectError);
    end
    access_expect(RegId | 12'h3, IdValue, 32'hffff_ffff, ExpectOkay, "ID with address bits 1:0 set");
    access_expect(12'h01e, 32'h0, 32'hffff_ffff, ExpectError, "unmapped offset with address bits 1:0 set");
    for (int i = 0; i < NumStaging; i++) begin
      access_expect(RegStaging + 12'(4 * i), held[i], 32'hffff_ffff, ExpectOkay, "staging after unmapped writes");
    end
    access_write(RegStaging + 12'(4 * DTag) + 12'h2, 32'h0000_5a5a, 4'hf, ExpectOkay);
    access_expect(RegStaging + 12'(4 * DTag), 32'h0000_5a5a, 32'hffff_ffff, ExpectOkay,
                  "TAG written with address bits 1:0 set");
    access_expect(RegStatus, 32'h0, 32'hff, ExpectOkay, "STATUS after unmapped writes");
    access_expect(RegSticky, 32'h0, 32'h3, ExpectOkay, "STICKY after unmapped writes");
    access_expect(RegIrqStatus, 32'h0, 32'h7, ExpectOkay, "IRQ_STATUS after unmapped writes");
    access_expect(RegIrqEnable, 32'h0, 32'hffff_ffff, ExpectOkay, "IRQ_ENABLE after unmapped writes");
  endtask

  // Cycles from the cycle an IRQ_ENABLE write acts (its second access cycle)
  // to the edge of irq_o
  task automatic access_irq_lag(logic [31:0] enable, string what);
    /* verilator no_inline_task */
    longint unsigned acts;
    access_write(RegIrqEnable, enable, 4'hf, ExpectOkay);
    acts = apb_first_cycle + 1;
    clocks(4);
    if (irq_edge_cycle - acts != IrqLag) begin
      access_fail($sformatf("%s: irq_o changed %0d cycles after the cycle the IRQ_ENABLE write acts, expected %0d",
                            what, longint'(irq_edge_cycle) - longint'(acts), IrqLag));
    end
  endtask

  // Refused push and W1C lanes with an invalid job from zero staging
  task automatic access_flags();
    /* verilator no_inline_task */
    logic [31:0] data;
    for (int i = 0; i < NumStaging; i++) access_write(RegStaging + 12'(4 * i), 32'h0, 4'hf, ExpectOkay);
    access_write(RegCtrl, CtrlPush, 4'hf, ExpectOkay);
    repeat (200) begin
      access_transfer(1'b0, RegCplInfo, 32'h0, 4'h0, ExpectOkay, data);
      if (data[31]) break;
    end
    access_expect(RegCplInfo, {1'b1, 12'h0, 3'(ResInvalid), 16'h0}, 32'hffff_ffff, ExpectOkay,
                  "record of the zero descriptor");
    access_expect(RegStatus, 32'h22, 32'hff, ExpectOkay, "STATUS after the invalid job");
    access_expect(RegIrqStatus, 32'h2, 32'h7, ExpectOkay, "IRQ_STATUS after the invalid job");
    access_write(RegCtrl, CtrlPush, 4'hf, ExpectError);
    access_expect(RegSticky, 32'h2, 32'h3, ExpectOkay, "STICKY after a push in the hold");
    access_expect(RegStatus, 32'h22, 32'hff, ExpectOkay, "STATUS after a push in the hold");

    access_write(RegSticky, 32'hffff_ffff, 4'he, ExpectOkay);
    access_expect(RegSticky, 32'h2, 32'h3, ExpectOkay, "STICKY after a W1C without lane 0");
    access_write(RegIrqStatus, 32'hffff_ffff, 4'he, ExpectOkay);
    access_expect(RegIrqStatus, 32'h2, 32'h7, ExpectOkay, "IRQ_STATUS after a W1C without lane 0");

    if (irq !== 1'b0) access_fail("irq_o high with IRQ_ENABLE clear");
    access_irq_lag(32'h2, "enable");
    if (irq !== 1'b1) access_fail("irq_o low with ERROR set and enabled");
    access_irq_lag(32'h0, "disable");

    access_write(RegSticky, 32'h1, 4'h1, ExpectOkay);
    access_expect(RegSticky, 32'h2, 32'h3, ExpectOkay, "STICKY after a W1C of the other flag");
    access_write(RegSticky, 32'h2, 4'h1, ExpectOkay);
    access_expect(RegSticky, 32'h0, 32'h3, ExpectOkay, "STICKY after its W1C");
    access_write(RegIrqStatus, 32'h2, 4'h1, ExpectOkay);
    access_expect(RegIrqStatus, 32'h0, 32'h7, ExpectOkay, "IRQ_STATUS after its W1C");
    access_write(RegCplPop, 32'h0, 4'hf, ExpectOkay);
    access_expect(RegCplInfo, 32'h0, 32'hffff_ffff, ExpectOkay, "CPL_INFO after the pop");
    access_write(RegCtrl, CtrlClear, 4'hf, ExpectOkay);
    access_expect(RegCtrl, 32'h0, 32'hffff_ffff, ExpectOkay, "CTRL after a clear");
    access_expect(RegStatus, 32'h0, 32'hff, ExpectOkay, "STATUS after the clear");
  endtask

  // Every register, back to back and with idle cycles between transfers
  task automatic test_apb_access();
    /* verilator no_inline_task */
    int unsigned idles[3] = '{0, 1, 3};
    logic [31:0] held[NumStaging];
    if (apb_wait_states < 0) $fatal(1, "access: +apb_wait_states is needed by this test");
    access_errors = 0;
    foreach (idles[k]) begin
      reset_dut(4);
      u_apb.idle_cycles = idles[k];
      access_reset_values($sformatf("reset values, %0d idle cycles", idles[k]));
      access_staging(held);
      access_irq_enable();
      access_read_only();
      access_unmapped(held);
      access_flags();
      $display("access: %0d idle cycles between transfers, %0d transfers so far, %0d failed checks", idles[k],
               apb_done_count, access_errors);
    end
    u_apb.idle_cycles = 0;
    if (u_mem.handshakes != 0) $fatal(1, "access: bus traffic without a valid job");
    if (access_errors != 0) $fatal(1, "access: %0d checks failed", access_errors);
  endtask

  // ===========================================================================
  // Transfers ended by reset
  // ===========================================================================

  // A reset pulse of one cycle in the setup, first or second access cycle of
  // a write. The transfer must leave no trace, and the first read after the
  // pulse starts in the cycle after it.
  task automatic test_apb_reset();
    /* verilator no_inline_task */
    string       phases[3]  = '{"setup", "first access", "second access"};
    logic [11:0] targets[3] = '{RegStaging + 12'(4 * DSize), RegIrqEnable, RegCtrl};
    logic [31:0] values[3]  = '{32'h00ff_00ff, 32'h7, CtrlPush};
    string       what;
    load_case();
    if (apb_wait_states < 0) $fatal(1, "reset: +apb_wait_states is needed by this test");
    access_errors = 0;
    set_windows(desc, 1'b0);
    u_apb.allow_abort = 1'b1;
    foreach (phases[p]) begin
      foreach (targets[t]) begin
        what = $sformatf("write of 0x%08h to 0x%03h, reset in the %s cycle", values[t], targets[t], phases[p]);
        reset_dut(4);
        write_desc(desc);
        stats_mark();
        fork
          u_apb.apb_write(targets[t], values[t], 4'hf, ExpectAny);
          begin
            clocks(p);
            rst_n <= 1'b0;
            clocks(1);
            rst_n <= 1'b1;
          end
        join
        if (!u_apb.last_aborted) access_fail($sformatf("%s: the transfer completed", what));
        access_reset_values(what);
        clocks(200);
        if (u_mem.valid_cycles != stat_valid_cycles) access_fail($sformatf("%s: bus traffic after reset", what));
        access_expect(RegStatus, 32'h0, 32'hff, ExpectOkay, what);
      end
    end
    u_apb.allow_abort = 1'b0;
    if (access_errors != 0) $fatal(1, "reset: %0d checks failed", access_errors);
    run_job("job after the transfers ended by reset");
  endtask

  // ===========================================================================
  // Tests: requests that meet, swept over cycles of identical runs
  // ===========================================================================

  // irq_o is registered from IRQ_STATUS, which is written at the end of the
  // completion cycle, so irq_o is first high two cycles after that cycle
  localparam int unsigned IrqLag      = 2;
  localparam int          SweepReach  = 2;

  // Cycles from the R beat or B handshake of an error response to its latch
  localparam int          ErrorLatchR = 4;
  localparam int          ErrorLatchB = 4;

  // Start cycle of a job from its irq_o rise and CPL_CYCLES, which counts the
  // start and completion cycles
  function automatic longint unsigned start_from_ports(longint unsigned rise, logic [31:0] cycles);
    return rise - IrqLag - longint'(cycles) + 1;
  endfunction

  // Push with four queued, swept across the start of the second job
  task automatic test_push_start_sweep();
    /* verilator no_inline_task */
    longint unsigned rise[2];
    logic [31:0]     cycles[2];
    longint unsigned reference;
    longint unsigned start;
    bit              accepted;
    bit              hit[int];
    string           verdict;
    load_case();
    push_race_run(0, 1'b0, rise, cycles, accepted);
    reference = start_from_ports(rise[1], cycles[1]);
    $display("push sweep: second job starts %0d cycles after the first push (irq_o at %0d, CPL_CYCLES %0d)",
             reference, rise[1], cycles[1]);

    for (int delta = -SweepReach; delta <= SweepReach; delta++) begin
      push_race_run(reference + longint'(delta), 1'b1, rise, cycles, accepted);
      start = start_from_ports(rise[1], cycles[1]);
      if (start != reference) begin
        $fatal(1, "push sweep: the second job started %0d cycles after the first push, %0d in the reference run",
               start, reference);
      end
      verdict = accepted ? "accepted" : "refused";
      $display("push sweep: push %0d cycles from the start %s", delta, verdict);
      if (accepted != (delta >= 0)) begin
        $fatal(1, "push sweep: a push %0d cycles from the start of a job with four queued was %s, expected the opposite",
               delta, verdict);
      end
      hit[delta] = 1'b1;
    end
    for (int delta = -1; delta <= 1; delta++) begin
      if (!hit.exists(delta)) $fatal(1, "push sweep: no push %0d cycles from the start", delta);
    end
    compare_expected("push sweep");
  endtask

  // One job from reset with an abort placed at offset from its push
  task automatic completion_abort_run(longint unsigned offset, bit act, output int result,
                                      output logic [31:0] cycles, output longint unsigned completion);
    /* verilator no_inline_task */
    longint unsigned push_access;
    logic            busy;
    logic            hold;
    int              queued;
    int              records;
    race_start(desc[DTag][15:0], push_access);
    u_mem.quiet_from_ext = 0;
    if (act) begin
      write_at(RegCtrl, CtrlAbort, push_access + offset, ExpectOkay, "abort sweep");
      u_mem.quiet_from_ext = ctrl_access_cycle + u_mem.quiet_slack;
    end
    wait_record();
    expect_idle_bus("abort sweep");
    pop_record();
    result     = int'(cpl_info[18:16]);
    cycles     = cpl_cycles;
    completion = 0;
    if (cpl_info[15:0] !== desc[DTag][15:0] || cpl_addr !== 32'h0 || (result != ResDone && result != ResAborted)) begin
      $fatal(1, "abort sweep: record tag 0x%04h result %0d address 0x%08h", cpl_info[15:0], result, cpl_addr);
    end
    read_status(busy, hold, queued, records);
    if (busy || queued != 0 || records != 0 || hold != (result == ResAborted)) begin
      $fatal(1, "abort sweep: STATUS busy %0b hold %0b queued %0d records %0d after a job that ended %0d", busy,
             hold, queued, records, result);
    end
    reg_expect(RegIrqStatus, result == ResAborted ? 32'h4 : 32'h1, 32'h7, "abort sweep");
    reg_expect(RegSticky, 32'h0, 32'h3, "abort sweep");
    if (result == ResDone) begin
      wait_irq_rise();
      completion = irq_rise_cycle - IrqLag - push_access;
    end
    reg_write(RegIrqStatus, 32'h7);
    if (hold) reg_write(RegCtrl, CtrlClear);
    u_mem.quiet_from_ext = 0;
  endtask

  // Abort swept across the completion cycle
  task automatic test_abort_sweep();
    /* verilator no_inline_task */
    int              result;
    logic [31:0]     cycles;
    logic [31:0]     reference_cycles;
    longint unsigned completion;
    longint unsigned reference;
    bit              hit[int];
    load_case();
    completion_abort_run(0, 1'b0, result, reference_cycles, reference);
    if (result != ResDone) $fatal(1, "abort sweep: the reference run ended %0d", result);
    $display("abort sweep: completion %0d cycles after the push, start %0d cycles after it", reference,
             reference - reference_cycles + 1);

    for (int delta = -SweepReach; delta <= SweepReach; delta++) begin
      completion_abort_run(reference + longint'(delta), 1'b1, result, cycles, completion);
      $display("abort sweep: abort %0d cycles from the completion cycle, result %0d, CPL_CYCLES %0d", delta, result,
               cycles);
      if (result == ResDone && (completion != reference || cycles != reference_cycles)) begin
        $fatal(1, "abort sweep: the job completed %0d cycles after the push with CPL_CYCLES %0d, the reference %0d and %0d",
               completion, cycles, reference, reference_cycles);
      end
      if ((result == ResAborted) != (delta < 0)) begin
        $fatal(1, "abort sweep: an abort %0d cycles from the completion cycle gave result %0d, expected %0d", delta,
               result, delta < 0 ? ResAborted : ResDone);
      end
      hit[delta] = 1'b1;
    end
    for (int delta = -1; delta <= 1; delta++) begin
      if (!hit.exists(delta)) $fatal(1, "abort sweep: no abort %0d cycles from the completion cycle", delta);
    end
  endtask

  // Aborts around each pass start. A reference run marks the cycles in which
  // no burst is outstanding or requested. Traffic resumes after such a gap at
  // the start of each pass, so an abort is written in each of the
  // WindowReach cycles before every gap end, which covers the cycle in which
  // the sequencer launches the pass. Each run must end ABORTED with its
  // record at most nine cycles after the last R beat or B handshake or
  // eleven after the abort write, whichever is later, with the bound
  // checkers on. The job then runs to its end and is matched with the model.
  localparam int unsigned WindowReach = 16;
  localparam int unsigned WindowRuns  = 320;
  localparam int unsigned WindowGap   = 8;

  bit              window_log = 1'b0;
  bit              window_quiet[longint unsigned];
  longint unsigned window_last_end = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((rvalid && rready) || (bvalid && bready)) window_last_end = u_mem.cycle;
      if (window_log) begin
        window_quiet[u_mem.cycle] = u_mem.outstanding_reads() == 0 && u_mem.outstanding_writes() == 0 && !arvalid
            && !awvalid;
      end
    end
  end

  task automatic test_abort_pass_window();
    /* verilator no_inline_task */
    longint unsigned push_access;
    longint unsigned reference;
    longint unsigned offsets[$];
    longint unsigned abort_cycle;
    longint unsigned completion;
    longint unsigned bound;
    int unsigned     quiet_run;
    int unsigned     gap_ends;
    bit              want[longint unsigned];
    string           what;
    load_case();

    // Reference run
    window_quiet.delete();
    window_log = 1'b1;
    race_start(desc[DTag][15:0], push_access);
    wait_record();
    window_log = 1'b0;
    expect_record(desc[DTag][15:0], ResDone, 32'h0, "pass window, reference");
    reference = push_access + cpl_cycles;

    // Offsets before each gap end
    quiet_run = 0;
    gap_ends  = 0;
    for (longint unsigned c = push_access + 1; c < reference; c++) begin
      if (!window_quiet.exists(c)) $fatal(1, "pass window: cycle %0d of the reference run was not logged", c);
      if (window_quiet[c]) begin
        quiet_run++;
      end else begin
        if (quiet_run >= WindowGap && c - push_access > WindowReach) begin
          $display("pass window: %0d quiet cycles end %0d cycles after the push", quiet_run, c - push_access);
          gap_ends++;
          for (longint unsigned k = c - push_access - WindowReach; k < c - push_access; k++) want[k] = 1'b1;
        end
        quiet_run = 0;
      end
    end
    foreach (want[k]) if (k >= 4 && push_access + k + 2 < reference) offsets.push_back(k);
    $display("pass window: %0d gap ends, %0d aborts, reference completion %0d cycles after the push", gap_ends,
             offsets.size(), cpl_cycles);
    if (gap_ends < 2) $fatal(1, "pass window: %0d gap ends in the reference run, the case needs passes", gap_ends);
    if (offsets.size() > WindowRuns) $fatal(1, "pass window: %0d aborts, past the %0d of the watchdog budget",
                                            offsets.size(), WindowRuns);

    // Aborts
    foreach (offsets[i]) begin
      what = $sformatf("pass window, abort %0d cycles after the push", offsets[i]);
      window_last_end = 0;
      race_start(desc[DTag][15:0], push_access);
      write_at(RegCtrl, CtrlAbort, push_access + offsets[i], ExpectOkay, what);
      abort_cycle          = ctrl_access_cycle;
      u_mem.quiet_from_ext = abort_cycle + u_mem.quiet_slack;
      wait_record();
      expect_idle_bus(what);
      pop_record();
      if (cpl_info[15:0] !== desc[DTag][15:0] || int'(cpl_info[18:16]) != ResAborted || cpl_addr !== 32'h0) begin
        $fatal(1, "%s: record tag 0x%04h result %0d address 0x%08h, expected ABORTED", what, cpl_info[15:0],
               cpl_info[18:16], cpl_addr);
      end
      completion = push_access + cpl_cycles;
      bound      = window_last_end + 9 > abort_cycle + 11 ? window_last_end + 9 : abort_cycle + 11;
      if (completion > bound) begin
        $fatal(1, "%s: record in cycle %0d, abort in cycle %0d, last R beat or B handshake in cycle %0d", what,
               completion, abort_cycle, window_last_end);
      end
      u_mem.quiet_from_ext = 0;
    end

    // The job after the aborts
    reset_dut(4);
    clocks(2);
    reg_write(RegIrqEnable, 32'h1);
    poison_expected();
    run_job("pass window, job after the aborts");
  endtask

  localparam int ActNone  = 0;
  localparam int ActPush  = 1;
  localparam int ActAbort = 2;

  // Error response of the failure sweeps, set from the plusargs
  string      failure_channel = "r";
  logic [1:0] failure_resp    = 2'b10;

  // A job from reset that gets an error response half way down level 0, on
  // an I1 read (R) or a flow write (B), with a push or an abort placed at
  // offset from its push. The R beat or B handshake that carries the error
  // comes error_at cycles after the push.
  task automatic failure_run(int action, longint unsigned offset, output bit refused, output int result,
                             output longint unsigned error_at);
    /* verilator no_inline_task */
    longint unsigned start;
    longint unsigned stride;
    int unsigned     rows;
    int unsigned     row_bytes;
    longint unsigned called;
    longint unsigned push_access;
    bit              fired;
    longint unsigned error_cycle;
    logic [31:0]     error_addr;
    logic            busy;
    logic            hold;
    int              queued;
    int              records;
    reset_dut(4);
    clocks(2);
    u_mem.inj_r_on       = 1'b0;
    u_mem.inj_b_on       = 1'b0;
    u_mem.quiet_from_ext = 0;
    if (failure_channel == "r") begin
      i1_region(desc, 0, start, stride, rows, row_bytes);
      u_mem.inj_r_resp = failure_resp;
      u_mem.inj_r_lo   = 33'(start);
      u_mem.inj_r_hi   = 33'(start + stride * rows);
      u_mem.inj_r_nth  = (rows / 2) * bursts_per_row(row_bytes) + 1;
      u_mem.inj_r_ids  = 'b001;
      u_mem.inj_r_on   = 1'b1;
    end else begin
      flow_region(desc, 0, start, stride, rows, row_bytes);
      u_mem.inj_b_resp = failure_resp;
      u_mem.inj_b_lo   = 33'(start);
      u_mem.inj_b_hi   = 33'(start + stride * rows);
      u_mem.inj_b_nth  = (rows / 2) * bursts_per_row(row_bytes) + 1;
      u_mem.inj_b_on   = 1'b1;
    end
    u_mem.inj_r_arm++;
    u_mem.inj_b_arm++;
    clocks(2);

    set_windows(desc, 1'b0);
    write_desc(desc);
    called = u_mem.cycle;
    push();
    push_access = ctrl_access_cycle;
    access_lag  = push_access - called;
    refused     = 1'b0;
    if (action == ActPush) begin
      reg_write(RegStaging + 12'(4 * DTag), (desc[DTag] & 32'hffff_0000) | 32'h1ff);
      write_at(RegCtrl, CtrlPush, push_access + offset, ExpectAny, "failure sweep");
      refused = u_apb.last_error;
    end else if (action == ActAbort) begin
      write_at(RegCtrl, CtrlAbort, push_access + offset, ExpectOkay, "failure sweep");
      u_mem.quiet_from_ext = ctrl_access_cycle + u_mem.quiet_slack;
    end

    wait_record();
    fired       = failure_channel == "r" ? u_mem.inj_r_fired : u_mem.inj_b_fired;
    error_cycle = failure_channel == "r" ? u_mem.inj_r_cycle : u_mem.inj_b_cycle;
    error_addr  = failure_channel == "r" ? u_mem.inj_r_addr[31:0] : u_mem.inj_b_addr[31:0];
    if (!fired || error_cycle == 0) $fatal(1, "failure sweep: the error response never came");
    error_at = error_cycle - push_access;
    expect_idle_bus("failure sweep");
    pop_record();
    result = int'(cpl_info[18:16]);
    if (cpl_info[15:0] !== desc[DTag][15:0] || (result != ResBusError && result != ResAborted) ||
        cpl_addr !== (result == ResBusError ? error_addr : 32'h0)) begin
      $fatal(1, "failure sweep: record tag 0x%04h result %0d address 0x%08h, the error was at 0x%08h",
             cpl_info[15:0], result, cpl_addr, error_addr);
    end
    read_status(busy, hold, queued, records);
    if (busy || !hold || queued != 0 || records != 0) begin
      $fatal(1, "failure sweep: STATUS busy %0b hold %0b queued %0d records %0d after the failed job", busy, hold,
             queued, records);
    end
    reg_expect(RegIrqStatus, result == ResAborted ? 32'h4 : 32'h2, 32'h7, "failure sweep");
    reg_expect(RegSticky, refused ? 32'h2 : 32'h0, 32'h3, "failure sweep");

    // an accepted push went with the queue, so nothing runs after the clear
    reg_write(RegSticky, 32'h3);
    reg_write(RegIrqStatus, 32'h7);
    reg_write(RegCtrl, CtrlClear);
    stats_mark();
    clocks(300);
    expect_status(1'b0, 1'b0, 0, 0, "failure sweep after the clear");
    if (u_mem.handshakes != stat_handshakes) $fatal(1, "failure sweep: a job ran after the clear");
    u_mem.inj_r_on       = 1'b0;
    u_mem.inj_b_on       = 1'b0;
    u_mem.quiet_from_ext = 0;
  endtask

  // Push and abort swept across the cycle a bus error is latched. No port
  // shows that cycle, so it is taken from both sweeps, which must agree:
  // the first refused push and the last abort that ends ABORTED.
  localparam int FailureFirst = -2;
  localparam int FailureLast  = 8;

  task automatic test_failure_latch_sweep();
    /* verilator no_inline_task */
    string           response;
    int              latch;
    string           beat;
    bit              refused;
    int              result;
    longint unsigned error_at;
    longint unsigned reference;
    int              first_refused;
    int              last_aborted;
    bit              refusals[int];
    int              results[int];
    bit              hit[int];
    string           verdict;
    load_case();
    if (!$value$plusargs("err_channel=%s", failure_channel)) $fatal(1, "test: +err_channel=r|b is missing");
    if (!$value$plusargs("err_resp=%s", response)) $fatal(1, "test: +err_resp=slverr|decerr is missing");
    if (failure_channel != "r" && failure_channel != "b") $fatal(1, "test: +err_channel=%s", failure_channel);
    if (response != "slverr" && response != "decerr") $fatal(1, "test: +err_resp=%s", response);
    failure_resp = response == "decerr" ? 2'b11 : 2'b10;
    latch        = failure_channel == "r" ? ErrorLatchR : ErrorLatchB;
    beat         = failure_channel == "r" ? "R beat" : "B handshake";

    failure_run(ActNone, 0, refused, result, reference);
    if (result != ResBusError) $fatal(1, "failure sweep: the reference run ended %0d", result);
    $display("failure sweep: %s on %s, the %s comes %0d cycles after the push", response, failure_channel, beat,
             reference);

    for (int delta = FailureFirst; delta <= FailureLast; delta++) begin
      failure_run(ActPush, reference + longint'(delta), refused, result, error_at);
      if (error_at != reference) $fatal(1, "failure sweep: the error came at push + %0d, not %0d", error_at, reference);
      refusals[delta] = refused;
      failure_run(ActAbort, reference + longint'(delta), refused, result, error_at);
      if (error_at != reference) $fatal(1, "failure sweep: the error came at push + %0d, not %0d", error_at, reference);
      results[delta] = result;
      hit[delta]     = 1'b1;
      verdict        = refusals[delta] ? "refused" : "accepted";
      $display("failure sweep: %0d cycles from the %s a push is %s and an abort ends %0d", delta, beat, verdict,
               results[delta]);
    end

    first_refused = FailureLast + 1;
    last_aborted  = FailureFirst - 1;
    for (int delta = FailureLast; delta >= FailureFirst; delta--) if (refusals[delta]) first_refused = delta;
    for (int delta = FailureFirst; delta <= FailureLast; delta++) if (results[delta] == ResAborted) last_aborted = delta;
    $display("failure sweep: pushes are refused from %0d cycles after the %s, aborts end ABORTED up to %0d",
             first_refused, beat, last_aborted);

    // The datasheet figure decides every run, ahead of the derived latch
    for (int delta = FailureFirst; delta <= FailureLast; delta++) begin
      if (refusals[delta] != (delta >= latch)) begin
        verdict = refusals[delta] ? "refused" : "accepted";
        $fatal(1, "failure sweep: a push %0d cycles from the %s was %s, the latch falls at %0d", delta, beat,
               verdict, latch);
      end
      if ((results[delta] == ResAborted) != (delta <= latch)) begin
        $fatal(1, "failure sweep: an abort %0d cycles from the %s ended %0d, the latch falls at %0d",
               delta, beat, results[delta], latch);
      end
    end
    for (int delta = latch - 1; delta <= latch + 1; delta++) begin
      if (!hit.exists(delta)) $fatal(1, "failure sweep: no run %0d cycles from the %s", delta, beat);
    end
    if (first_refused != last_aborted) begin
      $fatal(1, "failure sweep: pushes are refused from %0d cycles after the %s, but aborts end ABORTED up to %0d",
             first_refused, beat, last_aborted);
    end
    $display("failure sweep: the failure is latched %0d cycles after the %s", first_refused, beat);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin : main
    string test_name;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "tb: +test=<name> is missing");
    configure_bus();
    $display("tb: test %s, MAX_WIDTH %0d NUM_STAGES %0d PYR_LEVELS %0d", test_name, MAX_WIDTH, NUM_STAGES,
             PYR_LEVELS);
    clocks(2);
    reset_dut(8);

    // job runs of each test, for the watchdog
    case (test_name)
      "case_job":            if (!$value$plusargs("repeat=%d", test_runs)) test_runs = 1;
      "bus_error":           test_runs = 2;
      "abort":               test_runs = 2;
      "abort_at_completion": test_runs = 8;
      "queue_full":          test_runs = 5;
      "cpl_fifo_full":       test_runs = 6;
      "interrupts":          test_runs = 3;
      "staging_during_job":  test_runs = 2;
      "back_to_back":        test_runs = 3;
      "reset_mid_traffic":   test_runs = 2;
      "reset_in_pass":       test_runs = 2;
      "reset_one_cycle":     test_runs = OneCycleResets + 2;
      "push_at_start":       test_runs = 24;
      "irq_set_clear":       test_runs = 4;
      "apb_reset":           test_runs = 2;
      "push_start_sweep":    test_runs = 36;
      "abort_sweep":         test_runs = 6;
      "abort_pass_window":   test_runs = WindowRuns + 2;
      "failure_latch_sweep": test_runs = 23;
      default:               test_runs = 1;
    endcase

    case (test_name)
      "case_job":            test_case_job();
      "sequence":            test_sequence();
      "bus_error":           test_bus_error();
      "abort":               test_abort();
      "abort_idle":          test_abort_idle();
      "abort_at_completion": test_abort_at_completion();
      "queue_full":          test_queue_full();
      "cpl_fifo_full":       test_cpl_fifo_full();
      "interrupts":          test_interrupts();
      "irq_set_clear":       test_irq_set_clear();
      "push_at_start":       test_push_at_start();
      "staging_during_job":  test_staging_during_job();
      "back_to_back":        test_back_to_back();
      "reset_mid_traffic":   test_reset_mid_traffic();
      "reset_in_pass":       test_reset_in_pass();
      "reset_one_cycle":     test_reset_one_cycle();
      "register_map":        test_register_map();
      "apb_access":          test_apb_access();
      "apb_reset":           test_apb_reset();
      "push_start_sweep":    test_push_start_sweep();
      "abort_sweep":         test_abort_sweep();
      "abort_pass_window":   test_abort_pass_window();
      "failure_latch_sweep": test_failure_latch_sweep();
      default:               $fatal(1, "tb: unknown test '%s'", test_name);
    endcase
    if ($test$plusargs("flow_dump=") && !flow_dumped) $fatal(1, "tb: +flow_dump given but no flow was written");

    clocks(10);
    $display("TB PASS");
    $finish;
  end

endmodule
