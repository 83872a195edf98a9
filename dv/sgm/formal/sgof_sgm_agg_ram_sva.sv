// =============================================================================
// sgof_sgm_agg_ram_sva.sv : path RAM and skew buffer as simulation assertions
// =============================================================================

// Every word written to the path RAM or the skew buffer is tagged with the
// job, row pair, x and group of the slot that staged it, and every read is
// compared with the tag of the word that row must find. Rows are counted from
// the slots, so the checker needs no job configuration. The RAM access is
// registered, so a read reaches the RAM with its slot at StageIn, and a write
// requested in the clock of a clear lands after it with an unknown tag. The
// access is taken at the port request and registered here, as the port does.
module sgof_sgm_agg_ram_sva
  import sgof_pkg::DimW;
  import sgof_sgm_pkg::*;
  import sgof_sgm_agg_pkg::*;
#(
    parameter int          Offset    = 0,
    parameter int unsigned LineDepth = 64,
    parameter int unsigned SkewDepth = 32,
    parameter int unsigned LineAddrW = 6,
    parameter int unsigned SkewAddrW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic      [Stages:1] valid_i,
    input sgm_slot_t [Stages:1] slot_i,

    input logic                 line_push,
    input logic                 line_request,
    input logic                 line_request_we,
    input logic [LineAddrW-1:0] line_request_addr,
    input logic                 skew_push,
    input logic                 skew_request,
    input logic                 skew_request_we,
    input logic [SkewAddrW-1:0] skew_request_addr
);

  // The ports register the RAM access a clock after the request
  logic                 line_en;
  logic                 line_we;
  logic [LineAddrW-1:0] line_addr;
  logic                 skew_en;
  logic                 skew_we;
  logic [SkewAddrW-1:0] skew_addr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_en <= 1'b0;
      line_we <= 1'b0;
      skew_en <= 1'b0;
      skew_we <= 1'b0;
    end else begin
      line_en <= line_request;
      line_we <= line_request_we;
      skew_en <= skew_request;
      skew_we <= skew_request_we;
    end
    line_addr <= line_request_addr;
    skew_addr <= skew_request_addr;
  end

  typedef struct packed {
    logic              known;
    logic [15:0]       job;
    logic [DimW-1:0]   pair;
    logic [DimW-1:0]   x;
    logic [GroupW-1:0] group;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Row pairs of the slots
  // ---------------------------------------------------------------------------
  logic [    15:0] job_q;
  logic [DimW-1:0] a_pair_q;
  logic [DimW-1:0] b_pair_q;
  logic [DimW-1:0] pair_in;
  logic [DimW-1:0] pair_q   [Stages:StageRam];
  logic            in_end;

  assign in_end = valid_i[StageIn] && slot_i[StageIn].last && slot_i[StageIn].last_col;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (clear_i) begin
      job_q <= job_q + 1'b1;
    end
    if (!rst_ni || clear_i) begin
      a_pair_q <= '0;
      b_pair_q <= '0;
    end else if (in_end) begin
      if (slot_i[StageIn].row_b) begin
        b_pair_q <= b_pair_q + 1'b1;
      end else begin
        a_pair_q <= a_pair_q + 1'b1;
      end
    end
  end

  assign pair_in = slot_i[StageIn].row_b ? b_pair_q : a_pair_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[StageIn]) begin
      pair_q[StageRam] <= pair_in;
    end
    for (int stage = StageRam + 1; stage <= Stages; stage++) begin
      if (valid_i[stage-1]) begin
        pair_q[stage] <= pair_q[stage-1];
      end
    end
  end

  function automatic tag_t slot_tag(input int stage, input logic first_word);
    return
    '{
        known: 1'b1,
        job: job_q,
        pair: pair_q[stage],
        x: slot_i[stage].x,
        group: first_word ? '0 : slot_i[stage].group
    }
    ;
  endfunction

  // ---------------------------------------------------------------------------
  // Reads and staged words that are due
  // ---------------------------------------------------------------------------
  logic q_inside;
  logic line_due;
  logic skew_due;
  logic line_word_due;
  logic line_first_due;
  logic skew_word_due;
  logic skew_first_due;

  always_comb begin
    q_inside = 1'b1;
    if (Offset < 0) begin
      q_inside = slot_i[StageIn].x != '0;
    end else if (Offset > 0) begin
      q_inside = !slot_i[StageIn].last_col;
    end
  end

  assign line_due = valid_i[StageIn] && !slot_i[StageIn].row_b && !slot_i[StageIn].top_row && q_inside;
  assign skew_due = valid_i[StageIn] && slot_i[StageIn].row_b && q_inside;
  assign line_word_due = valid_i[StageWord] && slot_i[StageWord].row_b && !slot_i[StageWord].first;
  assign line_first_due = valid_i[Stages] && slot_i[Stages].row_b && slot_i[Stages].last;
  assign skew_word_due = valid_i[StageWord] && !slot_i[StageWord].row_b && !slot_i[StageWord].first;
  assign skew_first_due = valid_i[Stages] && !slot_i[Stages].row_b && slot_i[Stages].last;

  // ---------------------------------------------------------------------------
  // Tags of the staged and written words
  // ---------------------------------------------------------------------------
  logic        cleared_q;
  logic        line_write;
  logic        skew_write;
  tag_t        line_staged     [        $];
  tag_t        skew_staged     [        $];
  tag_t        line_tag        [LineDepth];
  tag_t        skew_tag        [SkewDepth];
  tag_t        line_expect;
  tag_t        skew_expect;
  int unsigned line_reads;
  int unsigned skew_reads;
  int unsigned line_pair_reads;
  int unsigned skew_pair_reads;

  assign line_expect = '{
          known: 1'b1,
          job: job_q,
          pair: pair_in - 1'b1,
          x: DimW'(32'(slot_i[StageIn].x) + Offset),
          group: slot_i[StageIn].group
      };
  assign skew_expect = '{
          known: 1'b1,
          job: job_q,
          pair: pair_in,
          x: DimW'(32'(slot_i[StageIn].x) + Offset),
          group: slot_i[StageIn].group
      };

  assign line_write = line_en && line_we && !cleared_q;
  assign skew_write = skew_en && skew_we && !cleared_q;

  always_ff @(posedge clk_i) begin
    cleared_q <= !rst_ni || clear_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_tag <= '{default: '0};
      skew_tag <= '{default: '0};
      line_reads <= 0;
      skew_reads <= 0;
      line_pair_reads <= 0;
      skew_pair_reads <= 0;
    end else begin
      if (clear_i) begin
        line_staged.delete();
        skew_staged.delete();
      end else begin
        if (line_write && (line_staged.size() != 0)) begin
          line_tag[line_addr] <= line_staged.pop_front();
        end else if (line_en && line_we) begin
          line_tag[line_addr] <= '0;
        end
        if (skew_write && (skew_staged.size() != 0)) begin
          skew_tag[skew_addr] <= skew_staged.pop_front();
        end else if (skew_en && skew_we) begin
          skew_tag[skew_addr] <= '0;
        end
        if (line_push) begin
          line_staged.push_back(line_first_due ? slot_tag(Stages, 1'b1) : slot_tag(StageWord, 1'b0));
        end
        if (skew_push) begin
          skew_staged.push_back(skew_first_due ? slot_tag(Stages, 1'b1) : slot_tag(StageWord, 1'b0));
        end
      end
      if (line_en && !line_we) begin
        line_reads <= line_reads + 1;
        if (pair_in >= 2) begin
          line_pair_reads <= line_pair_reads + 1;
        end
      end
      if (skew_en && !skew_we) begin
        skew_reads <= skew_reads + 1;
        if (pair_in >= 1) begin
          skew_pair_reads <= skew_pair_reads + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_line_read_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (line_en && !line_we) == line_due)
  else $error("path RAM read %0s for a slot that needs none", line_due ? "missing" : "issued");

  a_skew_read_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (skew_en && !skew_we) == skew_due)
  else $error("skew buffer read %0s for a slot that needs none", skew_due ? "missing" : "issued");

  a_line_push_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_push == (line_word_due || line_first_due))
  else $error("path RAM word staged out of turn");

  a_skew_push_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skew_push == (skew_word_due || skew_first_due))
  else $error("skew buffer word staged out of turn");

  a_line_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(line_word_due && line_first_due))
  else $error("two path RAM words due in one clock");

  a_skew_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(skew_word_due && skew_first_due))
  else $error("two skew buffer words due in one clock");

  a_line_write_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) line_write |-> line_staged.size() != 0)
  else $error("path RAM written with no staged word");

  a_skew_write_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) skew_write |-> skew_staged.size() != 0)
  else $error("skew buffer written with no staged word");

  a_line_read_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_en && !line_we |-> line_tag[line_addr] == line_expect)
  else
    $error(
        "path RAM read at x %0d group %0d of pair %0d finds pair %0d x %0d group %0d (known %0d), not the B row above",
        slot_i[StageIn].x,
        slot_i[StageIn].group,
        pair_in,
        line_tag[line_addr].pair,
        line_tag[line_addr].x,
        line_tag[line_addr].group,
        line_tag[line_addr].known
    );

  a_skew_read_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skew_en && !skew_we |-> skew_tag[skew_addr] == skew_expect)
  else
    $error(
        "skew buffer read at x %0d group %0d of pair %0d finds pair %0d x %0d group %0d (known %0d), not the A row above",
        slot_i[StageIn].x,
        slot_i[StageIn].group,
        pair_in,
        skew_tag[skew_addr].pair,
        skew_tag[skew_addr].x,
        skew_tag[skew_addr].group,
        skew_tag[skew_addr].known
    );

  final begin
    $display(
        "path %0d reads checked: %0d path RAM (%0d past the second pair), %0d skew buffer (%0d past the first pair)",
        Offset, line_reads, line_pair_reads, skew_reads, skew_pair_reads);
    if (line_pair_reads == 0 || skew_pair_reads == 0) begin
      $error("path %0d: no path RAM read past the second row pair or no skew read past the first", Offset);
    end
  end

endmodule

bind sgof_sgm_agg_upper sgof_sgm_agg_ram_sva #(
    .Offset   (Offset),
    .LineDepth(LineDepth),
    .SkewDepth(SkewDepth),
    .LineAddrW(LineAddrW),
    .SkewAddrW(SkewAddrW)
) u_sgof_sgm_agg_ram_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear_i),
    .valid_i          (valid_i),
    .slot_i           (slot_i),
    .line_push        (line_push),
    .line_request     (u_line.read_i || u_line.write),
    .line_request_we  (u_line.write),
    .line_request_addr(u_line.read_i ? u_line.read_addr_i : u_line.head.addr),
    .skew_push        (skew_push),
    .skew_request     (u_skew.read_i || u_skew.write),
    .skew_request_we  (u_skew.write),
    .skew_request_addr(u_skew.read_i ? u_skew.read_addr_i : u_skew.head.addr)
);
