// =============================================================================
// sgof_sgm_agg_formal_top.sv : aggregator path RAM proof harness
// =============================================================================

module sgof_sgm_agg_formal_top
  import sgof_pkg::DimW;
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter  int unsigned MAX_WIDTH  = 32,
    parameter  int unsigned MAX_DISP   = 32,
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned NDISP      = 32,
    parameter  bit          CHECK_LINE = 1'b1,
    parameter  bit          CHECK_SKEW = 1'b1,
    parameter  bit          DENSE      = 1'b0,
    parameter  bit          JOB_END    = 1'b1,
    localparam int unsigned Groups     = NDISP / Lanes,
    localparam int unsigned MaxGroups  = MAX_DISP / Lanes,
    localparam int unsigned StepW      = $clog2(5 * WIDTH + Skew + 1),
    localparam int unsigned PairW      = 3
) (
    input logic clk_i,

    input logic start_i,
    input logic tall_i,
    input logic flush_i,
    input logic gap_i,

    input cost_vec_t                cost_i,
    input logic      [PenaltyW-1:0] p1_i,
    input logic      [PenaltyW-1:0] p2_i,

    input logic [ PairW-1:0] watch_pair_i [6],
    input logic [  DimW-1:0] watch_x_i    [6],
    input logic [GroupW-1:0] watch_group_i[6]
);

  localparam int unsigned SlotNumW = StepW + $clog2(Groups) + 1;
  localparam int unsigned LineAddrW = $clog2(MAX_WIDTH * MaxGroups);
  localparam int unsigned SkewAddrW = $clog2(SkewPixels * MaxGroups);
  localparam int unsigned StageDepth = 2 * MaxGroups - 1;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int Offsets[3] = '{-1, 0, 1};

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  // A job starts once the slots of the job before have left the pipeline, as
  // the sequencer starts it only after the last word is written.
  logic [$clog2(Stages+1)-1:0] quiet_q;
  logic                        start;
  logic                        flush;
  logic [           PairW-1:0] watch_pair_q [6];
  logic [            DimW-1:0] watch_x_q    [6];
  logic [          GroupW-1:0] watch_group_q[6];

  assign start = start_i;
  assign flush = flush_i;


  // ---------------------------------------------------------------------------
  // Slot schedule
  // ---------------------------------------------------------------------------
  logic                     busy_q;
  logic                     tall_q;
  logic                     head_valid;
  sgm_slot_t                slot;
  logic      [   StepW-1:0] pixel;
  logic      [SlotNumW-1:0] a_slots;
  logic      [SlotNumW-1:0] b_slots;
  logic      [SlotNumW-1:0] head_time;

  sgof_sgm_formal_head #(
      .WIDTH  (WIDTH),
      .NDISP  (NDISP),
      .JOB_END(JOB_END)
  ) u_head (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start),
      .flush_i  (flush),
      .tall_i   (tall_i),
      .gap_i    (gap_i),
      .busy_o   (busy_q),
      .tall_o   (tall_q),
      .valid_o  (head_valid),
      .slot_o   (slot),
      .pixel_o  (pixel),
      .a_slots_o(a_slots),
      .b_slots_o(b_slots),
      .time_o   (head_time)
  );

  // Cover tasks and bounded fault checks run jobs without idle clocks or
  // flushes, which keeps their deep traces cheap
  if (DENSE) begin : g_dense
    always_ff @(posedge clk_i) begin
      assume (!gap_i && !flush_i);
    end
  end

  always_ff @(posedge clk_i) begin
    assume (!start_i || (!busy_q && (32'(quiet_q) == Stages)));
    assume (!(start_i && flush_i));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      quiet_q <= ($clog2(Stages + 1))'(Stages);
    end else if (head_valid) begin
      quiet_q <= '0;
    end else if (32'(quiet_q) < Stages) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Watched readers, one per RAM, legal for the job
  // ---------------------------------------------------------------------------
  logic [StepW-1:0] watch_pixel[6];

  for (genvar port = 0; port < 6; port++) begin : g_watch
    localparam bit Line = (port < 3);
    localparam int Offset = Offsets[port%3];

    function automatic logic legal(input logic [PairW-1:0] pair, input logic [DimW-1:0] x,
                                   input logic [GroupW-1:0] group, input logic tall);
      return (32'(group) < Groups) && (32'(x) < WIDTH) && (32'(x) + Offset >= 0) && (32'(x) + Offset < WIDTH)
          && (Line ? ((pair >= 1) && (2 * 32'(pair) < (tall ? 9 : 8))) : (2 * 32'(pair) + 1 < (tall ? 9 : 8)));
    endfunction

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        watch_pair_q[port]  <= PairW'(1);
        watch_x_q[port]     <= DimW'(1);
        watch_group_q[port] <= '0;
      end else if (start) begin
        watch_pair_q[port]  <= watch_pair_i[port];
        watch_x_q[port]     <= watch_x_i[port];
        watch_group_q[port] <= watch_group_i[port];
      end
    end

    always_ff @(posedge clk_i) begin
      assume (!start || legal(watch_pair_i[port], watch_x_i[port], watch_group_i[port], tall_i));
      if (rst_ni) begin
        assert (legal(watch_pair_q[port], watch_x_q[port], watch_group_q[port], tall_q));
      end
    end

    assign watch_pixel[port] = StepW'(32'(watch_pair_q[port]) * WIDTH + 32'(watch_x_q[port]));
  end

  // ---------------------------------------------------------------------------
  // Aggregator
  // ---------------------------------------------------------------------------
  sgof_sgm_ctl_if ctl ();
  sgof_sgm_cost_if cost ();
  sgof_sgm_sum_if sum ();

  assign ctl.start = start;
  assign ctl.flush = flush;
  assign ctl.cfg = '{
          width: DimW'(WIDTH),
          height: DimW'((start ? tall_i : tall_q) ? 9 : 8),
          ndisp: DispW'(NDISP),
          groups: GroupsW'(Groups),
          p1: p1_i,
          p2: p2_i,
          lr_en: 1'b1,
          lr_max: LrMaxW'(1)
      };
  assign cost.valid = head_valid;
  assign cost.word.slot = slot;
  assign cost.word.cost = cost_i;

  sgof_sgm_agg #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP)
  ) dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctl   (ctl),
      .in    (cost),
      .out   (sum)
  );

  // ---------------------------------------------------------------------------
  // Port properties
  // ---------------------------------------------------------------------------
  // The RAM access is taken at the port request. The part and slice
  // registers inside the ports are not part of this proof.
  logic                          port_push   [6];
  logic                          request_en  [6];
  logic                          request_we  [6];
  logic [         LineAddrW-1:0] request_addr[6];
  logic [       StageCountW-1:0] port_count  [6];
  logic [         LineAddrW-1:0] port_staged [6] [StageDepth];
  logic [$clog2(StageDepth)-1:0] port_rd_ptr [6];
  logic [$clog2(StageDepth)-1:0] port_wr_ptr [6];

  assign port_push[0] = dut.u_top_left.u_line.push_i;
  assign request_en[0] = (dut.u_top_left.u_line.read_i || dut.u_top_left.u_line.write);
  assign request_we[0] = dut.u_top_left.u_line.write;
  assign request_addr[0]  = LineAddrW'(dut.u_top_left.u_line.read_i ? dut.u_top_left.u_line.read_addr_i : dut.u_top_left.u_line.head.addr);
  assign port_count[0] = dut.u_top_left.u_line.u_stage.count_o;
  assign port_rd_ptr[0] = dut.u_top_left.u_line.u_stage.rd_ptr;
  assign port_wr_ptr[0] = dut.u_top_left.u_line.u_stage.wr_ptr;
  for (genvar entry = 0; entry < StageDepth; entry++) begin : g_staged0
    assign port_staged[0][entry] = LineAddrW'(dut.u_top_left.u_line.u_stage.mem[(32'(dut.u_top_left.u_line.u_stage.rd_ptr) + entry) % StageDepth] >> $bits(
        path_word_t
    ));
  end
  assign port_push[1] = dut.u_top.u_line.push_i;
  assign request_en[1] = (dut.u_top.u_line.read_i || dut.u_top.u_line.write);
  assign request_we[1] = dut.u_top.u_line.write;
  assign request_addr[1]  = LineAddrW'(dut.u_top.u_line.read_i ? dut.u_top.u_line.read_addr_i : dut.u_top.u_line.head.addr);
  assign port_count[1] = dut.u_top.u_line.u_stage.count_o;
  assign port_rd_ptr[1] = dut.u_top.u_line.u_stage.rd_ptr;
  assign port_wr_ptr[1] = dut.u_top.u_line.u_stage.wr_ptr;
  for (genvar entry = 0; entry < StageDepth; entry++) begin : g_staged1
    assign port_staged[1][entry] = LineAddrW'(dut.u_top.u_line.u_stage.mem[(32'(dut.u_top.u_line.u_stage.rd_ptr) + entry) % StageDepth] >> $bits(
        path_word_t
    ));
  end
  assign port_push[2] = dut.u_top_right.u_line.push_i;
  assign request_en[2] = (dut.u_top_right.u_line.read_i || dut.u_top_right.u_line.write);
  assign request_we[2] = dut.u_top_right.u_line.write;
  assign request_addr[2]  = LineAddrW'(dut.u_top_right.u_line.read_i ? dut.u_top_right.u_line.read_addr_i : dut.u_top_right.u_line.head.addr);
  assign port_count[2] = dut.u_top_right.u_line.u_stage.count_o;
  assign port_rd_ptr[2] = dut.u_top_right.u_line.u_stage.rd_ptr;
  assign port_wr_ptr[2] = dut.u_top_right.u_line.u_stage.wr_ptr;
  for (genvar entry = 0; entry < StageDepth; entry++) begin : g_staged2
    assign port_staged[2][entry] = LineAddrW'(dut.u_top_right.u_line.u_stage.mem[(32'(dut.u_top_right.u_line.u_stage.rd_ptr) + entry) % StageDepth] >> $bits(
        path_word_t
    ));
  end
  assign port_push[3] = dut.u_top_left.u_skew.push_i;
  assign request_en[3] = (dut.u_top_left.u_skew.read_i || dut.u_top_left.u_skew.write);
  assign request_we[3] = dut.u_top_left.u_skew.write;
  assign request_addr[3]  = LineAddrW'(dut.u_top_left.u_skew.read_i ? dut.u_top_left.u_skew.read_addr_i : dut.u_top_left.u_skew.head.addr);
  assign port_count[3] = dut.u_top_left.u_skew.u_stage.count_o;
  assign port_rd_ptr[3] = dut.u_top_left.u_skew.u_stage.rd_ptr;
  assign port_wr_ptr[3] = dut.u_top_left.u_skew.u_stage.wr_ptr;
  for (genvar entry = 0; entry < StageDepth; entry++) begin : g_staged3
    assign port_staged[3][entry] = LineAddrW'(dut.u_top_left.u_skew.u_stage.mem[(32'(dut.u_top_left.u_skew.u_stage.rd_ptr) + entry) % StageDepth] >> $bits(
        path_word_t
    ));
  end
  assign port_push[4] = dut.u_top.u_skew.push_i;
  assign request_en[4] = (dut.u_top.u_skew.read_i || dut.u_top.u_skew.write);
  assign request_we[4] = dut.u_top.u_skew.write;
  assign request_addr[4]  = LineAddrW'(dut.u_top.u_skew.read_i ? dut.u_top.u_skew.read_addr_i : dut.u_top.u_skew.head.addr);
  assign port_count[4] = dut.u_top.u_skew.u_stage.count_o;
  assign port_rd_ptr[4] = dut.u_top.u_skew.u_stage.rd_ptr;
  assign port_wr_ptr[4] = dut.u_top.u_skew.u_stage.wr_ptr;
  for (genvar entry = 0; entry < StageDepth; entry++) begin : g_staged4
    assign port_staged[4][entry] = LineAddrW'(dut.u_top.u_skew.u_stage.mem[(32'(dut.u_top.u_skew.u_stage.rd_ptr) + entry) % StageDepth] >> $bits(
        path_word_t
    ));
  end
  assign port_push[5] = dut.u_top_right.u_skew.push_i;
  assign request_en[5] = (dut.u_top_right.u_skew.read_i || dut.u_top_right.u_skew.write);
  assign request_we[5] = dut.u_top_right.u_skew.write;
  assign request_addr[5]  = LineAddrW'(dut.u_top_right.u_skew.read_i ? dut.u_top_right.u_skew.read_addr_i : dut.u_top_right.u_skew.head.addr);
  assign port_count[5] = dut.u_top_right.u_skew.u_stage.count_o;
  assign port_rd_ptr[5] = dut.u_top_right.u_skew.u_stage.rd_ptr;
  assign port_wr_ptr[5] = dut.u_top_right.u_skew.u_stage.wr_ptr;
  for (genvar entry = 0; entry < StageDepth; entry++) begin : g_staged5
    assign port_staged[5][entry] = LineAddrW'(dut.u_top_right.u_skew.u_stage.mem[(32'(dut.u_top_right.u_skew.u_stage.rd_ptr) + entry) % StageDepth] >> $bits(
        path_word_t
    ));
  end

  for (genvar port = 0; port < 6; port++) begin : g_port
    localparam bit Line = (port < 3);

    if (Line ? CHECK_LINE : CHECK_SKEW) begin : g_check
      logic [(Line ? LineAddrW : SkewAddrW)-1:0] staged[StageDepth];

      for (genvar entry = 0; entry < StageDepth; entry++) begin : g_entry
        assign staged[entry] = (Line ? LineAddrW : SkewAddrW)'(port_staged[port][entry]);
      end

      sgof_sgm_agg_ram_prop #(
          .Offset    (Offsets[port%3]),
          .LINE      (Line),
          .WIDTH     (WIDTH),
          .GROUPS    (Groups),
          .MAX_GROUPS(MaxGroups),
          .AddrW     (Line ? LineAddrW : SkewAddrW),
          .StageDepth(StageDepth),
          .NumW      (StepW),
          .SlotNumW  (SlotNumW),
          .CountW    (StageCountW)
      ) u_prop (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clear       (start || flush),
          .flush       (flush),
          .in_valid    (head_valid),
          .in_slot     (slot),
          .in_pixel    (pixel),
          .watch_pixel (watch_pixel[port]),
          .watch_group (watch_group_q[port]),
          .writer_slots(Line ? b_slots : a_slots),
          .reader_slots(Line ? a_slots : b_slots),
          .head_time   (head_time),
          .push        (port_push[port]),
          .request_en  (request_en[port]),
          .request_we  (request_we[port]),
          .request_addr((Line ? LineAddrW : SkewAddrW)'(request_addr[port])),
          .stage_count (port_count[port]),
          .stage_addr  (staged)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers: the aggregator's own counters follow the schedule
  // ---------------------------------------------------------------------------
  logic      [Stages:1]             valid_q;
  sgm_slot_t [Stages:1]             slot_q;
  logic      [Stages:1][PixelW-1:0] pixel_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], head_valid};
    end
    slot_q  <= {slot_q[Stages-1:1], slot};
    pixel_q <= {pixel_q[Stages-1:1], PixelW'(pixel)};
  end

  for (genvar stage = 1; stage <= Stages; stage++) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (rst_ni && valid_q[stage]) begin
        assert (dut.slot_q[stage] == slot_q[stage]);
        if (stage > 1) begin
          assert (dut.pixel_q[stage] == pixel_q[stage]);
        end
      end
    end
  end

  for (genvar port = 0; port < 6; port++) begin : g_fifo
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (32'(port_rd_ptr[port]) < StageDepth);
        assert (32'(port_count[port]) <= StageDepth);
        assert (32'(port_wr_ptr[port]) == (32'(port_rd_ptr[port]) + 32'(port_count[port])) % StageDepth);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (dut.valid_q == valid_q);
      assert (!dut.valid_q[StageIn] || (dut.slot_q[StageIn].row_b || !dut.slot_q[StageIn].last)
              || (dut.a_pixel_q + PixelW'(1) == PixelW'(a_slots / Groups)));
      assert ((dut.valid_q[StageIn] && !dut.slot_q[StageIn].row_b && dut.slot_q[StageIn].last)
              || (dut.a_pixel_q == PixelW'(a_slots / Groups)));
      assert ((dut.valid_q[StageIn] && dut.slot_q[StageIn].row_b && dut.slot_q[StageIn].last)
              || (dut.b_pixel_q == PixelW'(b_slots / Groups)));
      assert (!(dut.valid_q[StageIn] && dut.slot_q[StageIn].row_b && dut.slot_q[StageIn].last)
              || (dut.b_pixel_q + PixelW'(1) == PixelW'(b_slots / Groups)));
    end
  end

endmodule
