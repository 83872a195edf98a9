// =============================================================================
// sgof_axi_mem.sv : AXI4 subordinate memory model and bus monitor
// =============================================================================

module sgof_axi_mem
  import sgof_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,

    input  logic [AxiIdW-1:0]   awid_i,
    input  logic [AddrW-1:0]    awaddr_i,
    input  logic [7:0]          awlen_i,
    input  logic [2:0]          awsize_i,
    input  logic [1:0]          awburst_i,
    input  logic                awlock_i,
    input  logic [3:0]          awcache_i,
    input  logic [2:0]          awprot_i,
    input  logic [3:0]          awqos_i,
    input  logic                awvalid_i,
    output logic                awready_o,

    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [AxiStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,

    output logic [AxiIdW-1:0]   bid_o,
    output logic [1:0]          bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,

    input  logic [AxiIdW-1:0]   arid_i,
    input  logic [AddrW-1:0]    araddr_i,
    input  logic [7:0]          arlen_i,
    input  logic [2:0]          arsize_i,
    input  logic [1:0]          arburst_i,
    input  logic                arlock_i,
    input  logic [3:0]          arcache_i,
    input  logic [2:0]          arprot_i,
    input  logic [3:0]          arqos_i,
    input  logic                arvalid_i,
    output logic                arready_o,

    output logic [AxiIdW-1:0]   rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [1:0]          rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  localparam int         DirRead    = 1;
  localparam int         DirWrite   = 2;
  localparam logic [7:0] PoisonByte = 8'hc3;


  typedef struct {
    longint unsigned serial;
    logic [32:0]     addr;
    int unsigned     len;
    int unsigned     id;
    int unsigned     beat;
    logic [1:0]      resp;
    longint unsigned ready_at;
    int              region;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct {
    string       name;
    int unsigned dirs;
    int unsigned ids;
    logic [32:0] start;
    logic [32:0] stride;
    int unsigned rows;
    int unsigned row_bytes;
    int          level;
    bit          shared;
  } region_t;

  // ===========================================================================
  // Configuration, written by the testbench
  // ===========================================================================

  int unsigned rd_latency   = 100;
  int unsigned wr_latency   = 20;
  int unsigned awready_pct  = 100;
  int unsigned wready_pct   = 100;
  int unsigned arready_pct  = 100;
  int unsigned rvalid_pct   = 100;
  int unsigned bvalid_pct   = 100;
  bit          reorder      = 1'b0;
  bit          interleave   = 1'b0;
  int unsigned seed         = 32'h1234_5678;

  // error injection: the nth burst of a direction starting in [lo, hi) and
  // with an ID in the mask gets resp; resp OKAY only counts and marks it
  bit          inj_r_on     = 1'b0;
  int unsigned inj_r_arm    = 0;
  logic [1:0]  inj_r_resp   = RespOkay;
  logic [32:0] inj_r_lo     = '0;
  logic [32:0] inj_r_hi     = '0;
  int unsigned inj_r_nth    = 0;
  int unsigned inj_r_ids    = 16'hffff;
  bit          inj_b_on     = 1'b0;
  int unsigned inj_b_arm    = 0;
  logic [1:0]  inj_b_resp   = RespOkay;
  logic [32:0] inj_b_lo     = '0;
  logic [32:0] inj_b_hi     = '0;
  int unsigned inj_b_nth    = 0;

  // abort or other externally timed failure: no new burst after this cycle
  longint unsigned quiet_from_ext = 0;

  // A new VALID is still allowed this many cycles after an error response,
  // because the datasheet gives no latency from the port to the failure latch.
  int unsigned quiet_slack = 6;

  bit          trace  = 1'b0;
  bit          win_on = 1'b0;
  region_t     regions[$];

  // Level of the pass in progress, taken from its last read of a region of
  // one level. Regions whose rows other levels reuse match only in their own
  // level, because their addresses cannot tell the levels apart.
  int          pass_level = -1;

  // 16-byte words; bytes never written read as PoisonByte
  logic [AxiDataW-1:0] mem[bit [28:0]];

  // ===========================================================================
  // State and statistics, written here only
  // ===========================================================================

  // Explicit start values, because the simulations start from a random state
  longint unsigned cycle = 0;
  longint unsigned serial_next = 0;
  burst_t          rd_q[$];
  burst_t          aw_q[$];
  wbeat_t          w_q[$];
  burst_t          b_q[$];

  longint unsigned rd_beats = 0;
  longint unsigned wr_beats = 0;
  longint unsigned rd_bursts = 0;
  longint unsigned wr_bursts = 0;
  longint unsigned wr_strobe_bytes = 0;
  longint unsigned rd_beats_id[4] = '{default: 0};
  longint unsigned handshakes = 0;
  longint unsigned valid_cycles = 0;
  longint unsigned last_addr_cycle = 0;
  longint unsigned last_activity_cycle = 0;
  longint unsigned last_write_cycle = 0;

  int unsigned     inj_r_seen_arm = 0;
  int unsigned     inj_r_count = 0;
  bit              inj_r_fired = 1'b0;
  logic [32:0]     inj_r_addr = '0;
  longint unsigned inj_r_serial = 0;
  longint unsigned inj_r_cycle = 0;
  int unsigned     inj_b_seen_arm = 0;
  int unsigned     inj_b_count = 0;
  bit              inj_b_fired = 1'b0;
  logic [32:0]     inj_b_addr = '0;
  longint unsigned inj_b_serial = 0;
  longint unsigned inj_b_cycle = 0;
  longint unsigned quiet_from_int = 0;

  longint unsigned r_serial = 0;
  logic [31:0]     rng_aw = '0;
  logic [31:0]     rng_w = '0;
  logic [31:0]     rng_ar = '0;
  logic [31:0]     rng_r = '0;
  logic [31:0]     rng_b = '0;

  logic            prev_awvalid = '0;
  logic            prev_awready = '0;
  logic [63:0]     prev_aw = '0;
  logic            prev_arvalid = '0;
  logic            prev_arready = '0;
  logic [63:0]     prev_ar = '0;
  logic            prev_wvalid = '0;
  logic            prev_wready = '0;
  logic [AxiDataW+AxiStrbW:0] prev_w = '0;


  // ===========================================================================
  // Helpers for the testbench
  // ===========================================================================

  function automatic void win_clear();
    regions.delete();
    pass_level = -1;
  endfunction

  function automatic void win_add(string name, int unsigned dirs, int unsigned ids, logic [32:0] start,
                                  logic [32:0] stride, int unsigned rows, int unsigned row_bytes,
                                  int level = -1, bit shared = 1'b0);
    region_t r;
    r.name      = name;
    r.dirs      = dirs;
    r.ids       = ids;
    r.start     = start;
    r.stride    = stride;
    r.rows      = rows;
    r.row_bytes = row_bytes;
    r.level     = level;
    r.shared    = shared;
    regions.push_back(r);
  endfunction

  function automatic void put_byte(logic [32:0] addr, logic [7:0] data);
    if (!mem.exists(addr[32:4])) mem[addr[32:4]] = {AxiStrbW{PoisonByte}};
    mem[addr[32:4]][8*addr[3:0]+:8] = data;
  endfunction

  function automatic logic [7:0] get_byte(logic [32:0] addr);
    return mem.exists(addr[32:4]) ? mem[addr[32:4]][8*addr[3:0]+:8] : PoisonByte;
  endfunction

  function automatic logic [AxiDataW-1:0] get_word(logic [32:0] addr);
    return mem.exists(addr[32:4]) ? mem[addr[32:4]] : {AxiStrbW{PoisonByte}};
  endfunction

  function automatic bit word_exists(logic [32:0] addr);
    return mem.exists(addr[32:4]);
  endfunction

  function automatic int unsigned outstanding_reads();
    return rd_q.size();
  endfunction

  // Channel reads (IDs 0 and 1) and fills (ID 2) have separate limits
  function automatic int unsigned outstanding_of(bit fills);
    int unsigned count;
    count = 0;
    foreach (rd_q[i]) if ((rd_q[i].id == FillArId) == fills) count++;
    return count;
  endfunction

  function automatic int unsigned outstanding_writes();
    return aw_q.size() + b_q.size();
  endfunction

  function automatic int unsigned pending_wbeats();
    return w_q.size();
  endfunction

  // ===========================================================================
  // Internal functions
  // ===========================================================================

  function automatic logic [31:0] xorshift(logic [31:0] s);
    logic [31:0] x;
    x = s;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic [31:0] seed_for(int unsigned lane);
    logic [31:0] s;
    s = seed ^ (32'h9e37_79b9 * (lane + 1));
    if (s == 0) s = 32'h1;
    return xorshift(xorshift(s));
  endfunction

  function automatic logic [32:0] r16(logic [32:0] n);
    return (n + 33'd15) & ~33'd15;
  endfunction

  // index of the region that holds the whole burst, or -1
  function automatic int find_region(int dir, int unsigned id, logic [32:0] addr, int unsigned bytes);
    logic [32:0] offset;
    logic [32:0] row;
    logic [32:0] col;
    foreach (regions[i]) begin
      if ((regions[i].dirs & dir) == 0) continue;
      if (dir == DirRead && ((regions[i].ids >> id) & 1) == 0) continue;
      if (regions[i].shared && regions[i].level != pass_level) continue;
      if (addr < regions[i].start) continue;
      offset = addr - regions[i].start;
      row    = offset / regions[i].stride;
      col    = offset % regions[i].stride;
      if (row >= 33'(regions[i].rows)) continue;
      if (col + 33'(bytes) > r16(33'(regions[i].row_bytes))) continue;
      return i;
    end
    return -1;
  endfunction

  function automatic void check_addr(string ch, int dir, int unsigned id, logic [32:0] addr,
                                     logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                     logic lock, logic [3:0] cache, logic [2:0] prot,
                                     logic [3:0] qos, output int region);
    int unsigned bytes;
    bytes  = (int'(len) + 1) * BeatBytes;
    region = -1;
    if (burst !== 2'b01) $fatal(1, "axi %s: burst type %0d is not INCR at 0x%09h", ch, burst, addr);
    if (size !== 3'd4) $fatal(1, "axi %s: size %0d is not 16 bytes at 0x%09h", ch, size, addr);
    if (cache !== 4'b0011) $fatal(1, "axi %s: cache 0x%0h is not 0011 at 0x%09h", ch, cache, addr);
    if (lock !== 1'b0 || prot !== 3'b000 || qos !== 4'h0) begin
      $fatal(1, "axi %s: lock, prot or qos nonzero at 0x%09h", ch, addr);
    end
    if (addr[3:0] != 4'h0) $fatal(1, "axi %s: address 0x%09h not 16-byte aligned", ch, addr);
    if (int'(len) + 1 > MaxBurst) $fatal(1, "axi %s: %0d beats at 0x%09h", ch, int'(len) + 1, addr);
    if (int'(addr[11:0]) + bytes > 4096) $fatal(1, "axi %s: burst at 0x%09h crosses 4 KB", ch, addr);
    if (win_on) begin
      region = find_region(dir, id, addr, bytes);
      if (region < 0) begin
        $fatal(1, "axi %s: burst id %0d at 0x%09h, %0d bytes, lies in no row of the job's buffers%s",
               ch, id, addr, bytes, pass_level < 0 ? "" : $sformatf(" in a pass of level %0d", pass_level));
      end else if (dir == DirRead && regions[region].level >= 0 && !regions[region].shared) begin
        pass_level = regions[region].level;
      end
    end
  endfunction

  function automatic bit roll(inout logic [31:0] state, input int unsigned pct);
    state = xorshift(state);
    return (state % 100) < pct;
  endfunction

  // ===========================================================================
  // Channel processes
  // ===========================================================================

  always @(posedge clk_i) begin : bus
    burst_t          b;
    wbeat_t          w;
    int              region;
    int              pick;
    int              candidates[$];
    bit              seen[16];
    logic [32:0]     beat_addr;
    logic [32:0]     col;
    logic [AxiDataW-1:0] data;
    bit              in_row;
    bit              new_ar;
    bit              new_aw;

    cycle <= cycle + 1;

    if (!rst_ni) begin
      if (awvalid_i !== 1'b0 || wvalid_i !== 1'b0 || arvalid_i !== 1'b0 ||
          bready_i !== 1'b0 || rready_i !== 1'b0) begin
        $fatal(1, "axi: a VALID or READY output of the engine is high while rst_ni is low");
      end
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      awready_o    <= 1'b0;
      wready_o     <= 1'b0;
      arready_o    <= 1'b0;
      rvalid_o     <= 1'b0;
      rid_o        <= '0;
      rdata_o      <= '0;
      rresp_o      <= '0;
      rlast_o      <= 1'b0;
      bvalid_o     <= 1'b0;
      bid_o        <= '0;
      bresp_o      <= '0;
      prev_awvalid <= 1'b0;
      prev_arvalid <= 1'b0;
      prev_wvalid  <= 1'b0;
      pass_level   = -1;
      r_serial     = 0;
      rng_aw       = seed_for(0);
      rng_w        = seed_for(1);
      rng_ar       = seed_for(2);
      rng_r        = seed_for(3);
      rng_b        = seed_for(4);
    end else begin

      // -----------------------------------------------------------------------
      // Engine-side stability under backpressure
      // -----------------------------------------------------------------------

      if (prev_awvalid && !prev_awready) begin
        if (!awvalid_i || prev_aw != {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i,
                                      awcache_i, awprot_i, awqos_i}) begin
          $fatal(1, "axi aw: VALID dropped or payload changed before AWREADY");
        end
      end
      if (prev_arvalid && !prev_arready) begin
        if (!arvalid_i || prev_ar != {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i,
                                      arcache_i, arprot_i, arqos_i}) begin
          $fatal(1, "axi ar: VALID dropped or payload changed before ARREADY");
        end
      end
      if (prev_wvalid && !prev_wready) begin
        if (!wvalid_i || prev_w != {wdata_i, wstrb_i, wlast_i}) begin
          $fatal(1, "axi w: VALID dropped or payload changed before WREADY");
        end
      end
      if ($isunknown({awvalid_i, wvalid_i, arvalid_i, bready_i, rready_i})) begin
        $fatal(1, "axi: a VALID or READY output of the engine is unknown");
      end
      if (arvalid_i || awvalid_i || wvalid_i) valid_cycles++;
      if (rd_q.size() != 0 && !rready_i) begin
        $fatal(1, "axi r: RREADY low while %0d read bursts are outstanding", rd_q.size());
      end

      // -----------------------------------------------------------------------
      // No new burst after a failure
      // -----------------------------------------------------------------------

      new_ar = arvalid_i && !(prev_arvalid && !prev_arready);
      new_aw = awvalid_i && !(prev_awvalid && !prev_awready);
      if (new_ar || new_aw) begin
        if ((quiet_from_int != 0 && cycle >= quiet_from_int) ||
            (quiet_from_ext != 0 && cycle >= quiet_from_ext)) begin
          $fatal(1, "axi: new %s burst at 0x%09h after the job failed (cycle %0d)",
                 new_ar ? "read" : "write", new_ar ? 33'(araddr_i) : 33'(awaddr_i), cycle);
        end
      end

      prev_awvalid <= awvalid_i;
      prev_awready <= awready_o;
      prev_aw      <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i,
                       awprot_i, awqos_i};
      prev_arvalid <= arvalid_i;
      prev_arready <= arready_o;
      prev_ar      <= {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i,
                       arprot_i, arqos_i};
      prev_wvalid  <= wvalid_i;
      prev_wready  <= wready_o;
      prev_w       <= {wdata_i, wstrb_i, wlast_i};

      // -----------------------------------------------------------------------
      // Injection re-arm
      // -----------------------------------------------------------------------

      if (inj_r_arm != inj_r_seen_arm) begin
        inj_r_seen_arm = inj_r_arm;
        inj_r_count    = 0;
        inj_r_fired    = 1'b0;
        inj_r_cycle    = 0;
        inj_r_serial   = 0;
        quiet_from_int = 0;
      end
      if (inj_b_arm != inj_b_seen_arm) begin
        inj_b_seen_arm = inj_b_arm;
        inj_b_count    = 0;
        inj_b_fired    = 1'b0;
        inj_b_cycle    = 0;
        inj_b_serial   = 0;
        quiet_from_int = 0;
      end

      // -----------------------------------------------------------------------
      // AR channel
      // -----------------------------------------------------------------------

      if (arvalid_i && arready_o) begin
        check_addr("ar", DirRead, arid_i, 33'(araddr_i), arlen_i, arsize_i, arburst_i, arlock_i,
                   arcache_i, arprot_i, arqos_i, region);
        if (arid_i > 4'd2) $fatal(1, "axi ar: ARID %0d is not a stream of the engine", arid_i);
        b.serial   = ++serial_next;
        b.addr     = 33'(araddr_i);
        b.len      = arlen_i;
        b.id       = arid_i;
        b.beat     = 0;
        b.resp     = RespOkay;
        b.ready_at = cycle + rd_latency;
        b.region   = region;
        if (inj_r_on && !inj_r_fired && ((inj_r_ids >> arid_i) & 1) != 0 &&
            b.addr >= inj_r_lo && b.addr < inj_r_hi) begin
          inj_r_count++;
          if (inj_r_count == inj_r_nth) begin
            inj_r_fired  = 1'b1;
            inj_r_addr   = b.addr;
            inj_r_serial = b.serial;
            b.resp       = inj_r_resp;
          end
        end
        if (trace) $display("axi %0d: AR id %0d addr 0x%09h len %0d", cycle, b.id, b.addr, b.len + 1);
        rd_q.push_back(b);
        rd_bursts++;
        handshakes++;
        last_addr_cycle     = cycle;
        last_activity_cycle = cycle;
        if (outstanding_of(arid_i == FillArId) > (arid_i == FillArId ? MaxFillOut : MaxRdOut)) begin
          $fatal(1, "axi ar: %0d %s read bursts outstanding", outstanding_of(arid_i == FillArId),
                 arid_i == FillArId ? "fill" : "channel");
        end
      end

      // -----------------------------------------------------------------------
      // AW and W channels
      // -----------------------------------------------------------------------

      if (awvalid_i && awready_o) begin
        check_addr("aw", DirWrite, awid_i, 33'(awaddr_i), awlen_i, awsize_i, awburst_i, awlock_i,
                   awcache_i, awprot_i, awqos_i, region);
        if (awid_i != WriteId) $fatal(1, "axi aw: AWID %0d is not 0", awid_i);
        b.serial   = ++serial_next;
        b.addr     = 33'(awaddr_i);
        b.len      = awlen_i;
        b.id       = awid_i;
        b.beat     = 0;
        b.resp     = RespOkay;
        b.ready_at = 0;
        b.region   = region;
        if (inj_b_on && !inj_b_fired && b.addr >= inj_b_lo && b.addr < inj_b_hi) begin
          inj_b_count++;
          if (inj_b_count == inj_b_nth) begin
            inj_b_fired  = 1'b1;
            inj_b_addr   = b.addr;
            inj_b_serial = b.serial;
            b.resp       = inj_b_resp;
          end
        end
        if (trace) $display("axi %0d: AW addr 0x%09h len %0d", cycle, b.addr, b.len + 1);
        aw_q.push_back(b);
        wr_bursts++;
        handshakes++;
        last_addr_cycle     = cycle;
        last_activity_cycle = cycle;
        if (aw_q.size() + b_q.size() > MaxWrOut) begin
          $fatal(1, "axi aw: %0d write bursts outstanding", aw_q.size() + b_q.size());
        end
      end

      if (wvalid_i && wready_o) begin
        w.data = wdata_i;
        w.strb = wstrb_i;
        w.last = wlast_i;
        w_q.push_back(w);
        wr_beats++;
        last_activity_cycle = cycle;
        last_write_cycle    = cycle;
      end

      while (aw_q.size() != 0 && w_q.size() != 0) begin
        w         = w_q.pop_front();
        beat_addr = aw_q[0].addr + 33'(aw_q[0].beat * BeatBytes);
        if (w.last !== (aw_q[0].beat == aw_q[0].len)) begin
          $fatal(1, "axi w: WLAST %0b on beat %0d of a %0d-beat burst at 0x%09h", w.last,
                 aw_q[0].beat, aw_q[0].len + 1, aw_q[0].addr);
        end
        data = get_word(beat_addr);
        for (int k = 0; k < AxiStrbW; k++) begin
          if (aw_q[0].region >= 0) begin
            col    = (beat_addr + 33'(k) - regions[aw_q[0].region].start) % regions[aw_q[0].region].stride;
            in_row = col < 33'(regions[aw_q[0].region].row_bytes);
            if (w.strb[k] != in_row) begin
              $fatal(1, "axi w: WSTRB bit %0d is %0b at 0x%09h, row data of %s ends at column %0d",
                     k, w.strb[k], beat_addr, regions[aw_q[0].region].name,
                     regions[aw_q[0].region].row_bytes);
            end
          end
          if (w.strb[k]) begin
            data[8*k+:8] = w.data[8*k+:8];
            wr_strobe_bytes++;
          end
        end
        if (w.strb != '0) mem[beat_addr[32:4]] = data;
        if (aw_q[0].beat == aw_q[0].len) begin
          b          = aw_q.pop_front();
          b.ready_at = cycle + wr_latency;
          b_q.push_back(b);
        end else begin
          aw_q[0].beat = aw_q[0].beat + 1;
        end
      end
      if (aw_q.size() == 0 && w_q.size() > MaxBurst * MaxWrOut) begin
        $fatal(1, "axi w: %0d write beats without a burst address", w_q.size());
      end

      // -----------------------------------------------------------------------
      // B channel
      // -----------------------------------------------------------------------

      if (bvalid_o && bready_i) begin
        b = b_q.pop_front();
        last_activity_cycle = cycle;
        if (trace) $display("axi %0d: B addr 0x%09h resp %0d", cycle, b.addr, b.resp);
        if (b.resp != RespOkay && b.serial == inj_b_serial && inj_b_cycle == 0) begin
          inj_b_cycle    = cycle;
          quiet_from_int = cycle + quiet_slack;
        end
        bvalid_o <= 1'b0;
      end
      if (!(bvalid_o && !bready_i)) begin
        if (b_q.size() != 0 && b_q[0].ready_at <= cycle && roll(rng_b, bvalid_pct)) begin
          bvalid_o <= 1'b1;
          bid_o    <= 4'(b_q[0].id);
          bresp_o  <= b_q[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // -----------------------------------------------------------------------
      // R channel
      // -----------------------------------------------------------------------

      if (rvalid_o && rready_i) begin
        pick = -1;
        foreach (rd_q[i]) if (rd_q[i].serial == r_serial) pick = i;
        if (pick < 0) $fatal(1, "axi r: lost the burst of the presented beat");
        if (rd_q[pick].resp != RespOkay && rd_q[pick].serial == inj_r_serial && inj_r_cycle == 0) begin
          inj_r_cycle    = cycle;
          quiet_from_int = cycle + quiet_slack;
        end
        rd_beats++;
        rd_beats_id[rd_q[pick].id & 3]++;
        last_activity_cycle = cycle;
        if (rd_q[pick].beat == rd_q[pick].len) begin
          if (trace) $display("axi %0d: R last id %0d addr 0x%09h", cycle, rd_q[pick].id, rd_q[pick].addr);
          rd_q.delete(pick);
          r_serial = 0;
        end else begin
          rd_q[pick].beat = rd_q[pick].beat + 1;
        end
      end

      if (!(rvalid_o && !rready_i)) begin
        candidates.delete();
        foreach (seen[i]) seen[i] = 1'b0;

        // bursts in flight keep their beats together unless interleaving
        foreach (rd_q[i]) begin
          if (seen[rd_q[i].id]) continue;
          seen[rd_q[i].id] = 1'b1;
          if (rd_q[i].ready_at > cycle) continue;
          if (!reorder && i != 0) continue;
          if (!interleave && r_serial != 0 && rd_q[i].serial != r_serial) continue;
          candidates.push_back(i);
        end

        pick = -1;
        if (candidates.size() != 0 && roll(rng_r, rvalid_pct)) begin
          rng_r = xorshift(rng_r);
          pick  = candidates[rng_r % candidates.size()];
        end

        if (pick >= 0) begin
          beat_addr = rd_q[pick].addr + 33'(rd_q[pick].beat * BeatBytes);
          data      = get_word(beat_addr);
          r_serial = rd_q[pick].serial;
          rvalid_o <= 1'b1;
          rid_o    <= 4'(rd_q[pick].id);
          rdata_o  <= data;
          rresp_o  <= rd_q[pick].resp;
          rlast_o  <= rd_q[pick].beat == rd_q[pick].len;
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
          if (interleave) r_serial = 0;
        end
      end

      // -----------------------------------------------------------------------
      // Address and data ready
      // -----------------------------------------------------------------------

      awready_o <= roll(rng_aw, awready_pct);
      wready_o  <= roll(rng_w, wready_pct);
      arready_o <= roll(rng_ar, arready_pct);
    end
  end

endmodule
