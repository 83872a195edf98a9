// =============================================================================
// sgof_sgm_select_formal_top.sv : select unit word order proof harness
// =============================================================================

module sgof_sgm_select_formal_top
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter  int unsigned MAX_DISP = 32,
    parameter  int unsigned WIDTH    = 32,
    parameter  int unsigned NDISP    = 32,
    parameter  bit          DENSE    = 1'b0,
    parameter  bit          JOB_END  = 1'b1,
    localparam int unsigned Groups   = NDISP / Lanes,
    localparam int unsigned StepW    = $clog2(5 * WIDTH + Skew + 1),
    localparam int unsigned SlotNumW = StepW + $clog2(Groups) + 1
) (
    input logic clk_i,

    input logic start_i,
    input logic tall_i,
    input logic flush_i,
    input logic gap_i,

    input sum_vec_t              sum_i,
    input logic                  lr_en_i,
    input logic     [LrMaxW-1:0] lr_max_i
);

  localparam int unsigned SeqW = $clog2(2 * MAX_DISP) + 1;
  localparam int unsigned LeftW = $clog2(MAX_DISP);
  localparam int unsigned CountW = StepW;

  // Clocks from the last slot of a job to its last word, with margin. The
  // sequencer starts the next job only after the last word.
  localparam int unsigned Drain = 2 * NDISP + 16;
  localparam int unsigned QuietW = $clog2(Drain + 1);

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Job control and slot schedule
  // ---------------------------------------------------------------------------
  logic                     busy;
  logic                     tall;
  logic                     head_valid;
  sgm_slot_t                slot;
  logic      [   StepW-1:0] pixel;
  logic      [SlotNumW-1:0] a_slots;
  logic      [SlotNumW-1:0] b_slots;
  logic      [  QuietW-1:0] quiet_q;
  logic                     lr_en_q;
  logic      [  LrMaxW-1:0] lr_max_q;

  // Cover tasks and bounded fault checks run jobs without idle clocks or
  // flushes, which keeps their deep traces cheap
  if (DENSE) begin : g_dense
    always_ff @(posedge clk_i) begin
      assume (!gap_i && !flush_i);
    end
  end

  always_ff @(posedge clk_i) begin
    assume (!start_i || (!busy && (32'(quiet_q) == Drain)));
    assume (!(start_i && flush_i));
  end

  sgof_sgm_formal_head #(
      .WIDTH  (WIDTH),
      .NDISP  (NDISP),
      .JOB_END(JOB_END)
  ) u_head (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .flush_i  (flush_i),
      .tall_i   (tall_i),
      .gap_i    (gap_i),
      .busy_o   (busy),
      .tall_o   (tall),
      .valid_o  (head_valid),
      .slot_o   (slot),
      .pixel_o  (pixel),
      .a_slots_o(a_slots),
      .b_slots_o(b_slots),
      .time_o   ()
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q <= QuietW'(Drain);
    end else if (flush_i) begin
      quiet_q <= QuietW'(Drain);
    end else if (head_valid || start_i) begin
      quiet_q <= '0;
    end else if (32'(quiet_q) < Drain) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      lr_en_q  <= lr_en_i;
      lr_max_q <= lr_max_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Select unit
  // ---------------------------------------------------------------------------
  sgof_sgm_ctl_if ctl ();
  sgof_sgm_sum_if sum ();
  sgof_wr_if even_out ();
  sgof_wr_if odd_out ();

  assign ctl.start = start_i;
  assign ctl.flush = flush_i;
  assign ctl.cfg = '{
          width: DimW'(WIDTH),
          height: DimW'((start_i ? tall_i : tall) ? 9 : 8),
          ndisp: DispW'(NDISP),
          groups: GroupsW'(Groups),
          p1: PenaltyW'(10),
          p2: PenaltyW'(120),
          lr_en: start_i ? lr_en_i : lr_en_q,
          lr_max: start_i ? lr_max_i : lr_max_q
      };
  assign sum.valid = head_valid;
  assign sum.word.slot = slot;
  assign sum.word.sum = sum_i;

  assign even_out.ready = 1'b1;
  assign even_out.credit_ret = 1'b0;
  assign odd_out.ready = 1'b1;
  assign odd_out.credit_ret = 1'b0;

  sgof_sgm_select #(
      .MAX_DISP(MAX_DISP)
  ) dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ctl     (ctl),
      .in      (sum),
      .even_out(even_out),
      .odd_out (odd_out)
  );

  // ---------------------------------------------------------------------------
  // Word order of each stream
  // ---------------------------------------------------------------------------
  logic drained;

  assign drained = !busy && (32'(quiet_q) == Drain);

  sgof_sgm_select_order_prop #(
      .MAX_DISP(MAX_DISP),
      .CountW  (CountW),
      .SeqW    (SeqW),
      .DRAIN   (Drain),
      .WIDTH   (WIDTH),
      .NDISP   (NDISP),
      .GROUPS  (Groups),
      .QuietW  (QuietW)
  ) u_even (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear     (start_i || flush_i),
      .flush     (flush_i),
      .pixel_in  (head_valid && !slot.row_b && slot.last),
      .admitted  (CountW'(a_slots / Groups)),
      .ended     (!busy),
      .quiet     (quiet_q),
      .left_we   (dut.u_row_a.u_left.we_i),
      .left_waddr(dut.u_row_a.u_left.waddr_i),
      .emit      (dut.u_row_a.emit),
      .emit_addr (dut.u_row_a.u_left.raddr_i),
      .out_valid (even_out.valid),
      .in_seq    (dut.pixel_q[0]),
      .left_seq  (dut.u_row_a.left_seq_i),
      .stored_seq(dut.u_row_a.stored_q),
      .emit_seq  (dut.u_row_a.emit_q),
      .final_seq (dut.u_row_a.final_q)
  );

  sgof_sgm_select_order_prop #(
      .MAX_DISP(MAX_DISP),
      .CountW  (CountW),
      .SeqW    (SeqW),
      .DRAIN   (Drain),
      .WIDTH   (WIDTH),
      .NDISP   (NDISP),
      .GROUPS  (Groups),
      .QuietW  (QuietW)
  ) u_odd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear     (start_i || flush_i),
      .flush     (flush_i),
      .pixel_in  (head_valid && slot.row_b && slot.last),
      .admitted  (CountW'(b_slots / Groups)),
      .ended     (!busy),
      .quiet     (quiet_q),
      .left_we   (dut.u_row_b.u_left.we_i),
      .left_waddr(dut.u_row_b.u_left.waddr_i),
      .emit      (dut.u_row_b.emit),
      .emit_addr (dut.u_row_b.u_left.raddr_i),
      .out_valid (odd_out.valid),
      .in_seq    (dut.pixel_q[1]),
      .left_seq  (dut.u_row_b.left_seq_i),
      .stored_seq(dut.u_row_b.stored_q),
      .emit_seq  (dut.u_row_b.emit_q),
      .final_seq (dut.u_row_b.final_q)
  );

  // ---------------------------------------------------------------------------
  // First rows out and every word of a job out
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (even_out.valid && (32'(u_even.written_q) == WIDTH - 1));
      cover (odd_out.valid && (32'(u_odd.written_q) == WIDTH - 1));
      if (JOB_END) begin
        cover (drained && !tall && (a_slots != '0));
      end
    end
  end

endmodule
