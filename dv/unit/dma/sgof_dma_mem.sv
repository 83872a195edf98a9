// =============================================================================
// sgof_dma_mem.sv : AXI4 memory model for the DMA testbench
// =============================================================================

// Read data of different IDs is returned in random order, one beat at a
// time, so bursts of different IDs interleave. Each ID stays in order.
module sgof_dma_mem
  import sgof_dma_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  3:0] awid_i,
    input  logic [ 31:0] awaddr_i,
    input  logic [  7:0] awlen_i,
    input  logic [  2:0] awsize_i,
    input  logic [  1:0] awburst_i,
    input  logic         awvalid_i,
    output logic         awready_o,
    input  logic [127:0] wdata_i,
    input  logic [ 15:0] wstrb_i,
    input  logic         wlast_i,
    input  logic         wvalid_i,
    output logic         wready_o,
    output logic [  3:0] bid_o,
    output logic [  1:0] bresp_o,
    output logic         bvalid_o,
    input  logic         bready_i,
    input  logic [  3:0] arid_i,
    input  logic [ 31:0] araddr_i,
    input  logic [  7:0] arlen_i,
    input  logic [  2:0] arsize_i,
    input  logic [  1:0] arburst_i,
    input  logic         arvalid_i,
    output logic         arready_o,
    output logic [  3:0] rid_o,
    output logic [127:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o,
    output logic         rvalid_o,
    input  logic         rready_i
);

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     id;
    longint unsigned due;
    logic [1:0]      resp;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  // Settings, written by the testbench
  int unsigned           latency = 20;
  int unsigned           ar_gap = 0;
  int unsigned           aw_gap = 0;
  int unsigned           w_gap = 0;
  int unsigned           r_gap = 0;
  int unsigned           b_gap = 0;
  bit                    r_err_armed = 0;
  longint unsigned       r_err_addr = 0;
  logic            [1:0] r_err_resp = 2'b10;
  bit                    b_err_armed = 0;
  longint unsigned       b_err_addr = 0;
  logic            [1:0] b_err_resp = 2'b10;

  // Counters, read by the testbench
  longint unsigned       cycle = 0;
  longint unsigned       rd_bytes = 0;
  longint unsigned       wr_bytes = 0;
  int unsigned           ar_count = 0;
  int unsigned           aw_count = 0;

  burst_t                rd_queue           [4] [$];
  int unsigned           rd_beat            [4];
  burst_t                aw_queue           [$];
  wbeat_t                w_queue            [$];
  burst_t                b_queue            [$];
  int unsigned           w_beat;
  logic            [1:0] r_id;

  function automatic int unsigned reads_pending();
    int unsigned total = 0;
    for (int id = 0; id < 4; id++) begin
      total += rd_queue[id].size();
    end
    return total;
  endfunction

  function automatic int unsigned writes_pending();
    return aw_queue.size() + b_queue.size();
  endfunction

  function automatic int unsigned w_beats_waiting();
    return w_queue.size();
  endfunction

  function automatic void check_burst(string kind, longint unsigned addr, int unsigned len, logic [2:0] size,
                                      logic [1:0] burst);
    if (size != 3'd4 || burst != 2'b01 || len > 15 || addr[3:0] != 0) begin
      $fatal(1, "memory: bad %s burst addr %h len %0d size %0d burst %0d", kind, addr, len, size, burst);
    end
    if ((addr & 64'hFFF) + 16 * longint'(len + 1) > 4096) begin
      $fatal(1, "memory: %s burst at %h, %0d beats, crosses 4 KB", kind, addr, len + 1);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int id = 0; id < 4; id++) begin
        rd_queue[id].delete();
        rd_beat[id] = 0;
      end
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      w_beat = 0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
    end else begin
      cycle++;

      // Read address
      if (arvalid_i && arready_o) begin
        burst_t burst;
        check_burst("read", longint'(araddr_i), int'(arlen_i), arsize_i, arburst_i);
        burst.addr = longint'(araddr_i);
        burst.len  = int'(arlen_i);
        burst.id   = int'(arid_i);
        burst.due  = cycle + longint'(latency);
        if (arid_i > 4'd3) begin
          $fatal(1, "memory: ARID %0d out of range", arid_i);
        end
        burst.resp = 2'b00;
        if (r_err_armed && burst.addr == r_err_addr) begin
          burst.resp  = r_err_resp;
          r_err_armed = 0;
        end
        rd_queue[arid_i[1:0]].push_back(burst);
        ar_count++;
      end
      arready_o <= ($urandom_range(99) >= ar_gap);

      // Read data
      if (rvalid_o && rready_i) begin
        rd_bytes += 16;
        if (rd_beat[r_id] == rd_queue[r_id][0].len) begin
          rd_beat[r_id] = 0;
          void'(rd_queue[r_id].pop_front());
        end else begin
          rd_beat[r_id]++;
        end
      end
      if (!rvalid_o || rready_i) begin
        int unsigned ready_ids[$];
        ready_ids.delete();
        for (int id = 0; id < 4; id++) begin
          if (rd_queue[id].size() > 0 && rd_queue[id][0].due <= cycle) begin
            ready_ids.push_back(id);
          end
        end
        if (ready_ids.size() > 0 && $urandom_range(99) >= r_gap) begin
          burst_t head;
          r_id = 2'(ready_ids[$urandom_range(ready_ids.size()-1)]);
          head = rd_queue[r_id][0];
          rvalid_o <= 1'b1;
          rid_o    <= 4'(r_id);
          rdata_o  <= peek_beat(head.addr + 16 * rd_beat[r_id]);
          rresp_o  <= head.resp;
          rlast_o  <= (rd_beat[r_id] == head.len);
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // Write address and data
      if (awvalid_i && awready_o) begin
        burst_t burst;
        check_burst("write", longint'(awaddr_i), int'(awlen_i), awsize_i, awburst_i);
        burst.addr = longint'(awaddr_i);
        burst.len  = int'(awlen_i);
        burst.id   = int'(awid_i);
        burst.resp = 2'b00;
        if (b_err_armed && burst.addr == b_err_addr) begin
          burst.resp  = b_err_resp;
          b_err_armed = 0;
        end
        aw_queue.push_back(burst);
        aw_count++;
      end
      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        w_queue.push_back(beat);
      end
      awready_o <= ($urandom_range(99) >= aw_gap);
      wready_o  <= ($urandom_range(99) >= w_gap);

      // Apply W beats to the oldest burst
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        wbeat_t beat;
        longint unsigned base;
        beat = w_queue.pop_front();
        base = aw_queue[0].addr + 16 * w_beat;
        for (int lane = 0; lane < 16; lane++) begin
          if (beat.strb[lane]) begin
            poke(base + longint'(lane), beat.data[8*lane+:8]);
            wr_bytes++;
          end
        end
        if (beat.last != (w_beat == aw_queue[0].len)) begin
          $fatal(1, "memory: WLAST %0d on beat %0d of a %0d-beat burst at %h", beat.last, w_beat,
                 aw_queue[0].len + 1, aw_queue[0].addr);
        end
        if (w_beat == aw_queue[0].len) begin
          burst_t done;
          done     = aw_queue.pop_front();
          done.due = cycle + longint'(latency);
          b_queue.push_back(done);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Write response
      if (bvalid_o && bready_i) begin
        void'(b_queue.pop_front());
      end
      if (!bvalid_o || bready_i) begin
        if (b_queue.size() > 0 && b_queue[0].due <= cycle && $urandom_range(99) >= b_gap) begin
          bvalid_o <= 1'b1;
          bid_o    <= 4'(b_queue[0].id);
          bresp_o  <= b_queue[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
