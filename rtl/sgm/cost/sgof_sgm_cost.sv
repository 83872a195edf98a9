// =============================================================================
// sgof_sgm_cost.sv : census Hamming distances of 16 disparities
// =============================================================================

module sgof_sgm_cost
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter int unsigned MAX_DISP = SgmDefaultMaxDisp
) (
    input logic clk_i,
    input logic rst_ni,

    sgof_sgm_ctl_if.unit ctl,

    sgof_sgm_census_if.dst in,
    sgof_sgm_cost_if.src   out
);

  localparam int unsigned MaxGroups = MAX_DISP / Lanes;
  localparam int unsigned ChunkBits = 6;
  localparam int unsigned Chunks = CensusW / ChunkBits;
  localparam int unsigned ChunkW = $clog2(ChunkBits + 1);
  localparam int unsigned HalfW = $clog2(CensusW / 2 + 1);
  localparam int unsigned Latency = 5;

  typedef logic [Lanes-1:0][CensusW-1:0] lane_census_t;
  typedef logic [Lanes-1:0][Chunks-1:0][ChunkW-1:0] lane_chunks_t;
  typedef logic [Lanes-1:0][1:0][HalfW-1:0] lane_halves_t;

  logic flush;

  assign flush = ctl.flush;

  // ---------------------------------------------------------------------------
  // Valid pipe
  // ---------------------------------------------------------------------------
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in.valid};
    end
  end

  assign out.valid = valid_q[Latency-1];

  // ---------------------------------------------------------------------------
  // Right descriptor windows of rows A and B
  // ---------------------------------------------------------------------------
  // Entry d of a row's window holds right(x - d) of that row's current pixel.
  // The window shifts on group 0 and its valid bits restart at x = 0, so an
  // entry left from the row before is never used. The windows are packed
  // because synthesis takes an unpacked array for a memory, and the flow stops
  // on an inferred memory of more than 4,096 bits.
  logic      [         1:0][MAX_DISP-1:0][CensusW-1:0] window;
  logic      [MAX_DISP-1:0]                            window_valid[2];
  sgm_slot_t                                           slot_1;
  census_t                                             left_1;

  logic      [         1:0]                            shift;

  assign shift[0] = in.valid && in.word.slot.first && !in.word.slot.row_b;
  assign shift[1] = in.valid && in.word.slot.first && in.word.slot.row_b;

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < 2; row++) begin
      if (shift[row]) begin
        window[row][0] <= in.word.right;
        for (int unsigned disp = 1; disp < MAX_DISP; disp++) begin
          window[row][disp] <= window[row][disp-1];
        end
        window_valid[row] <= (in.word.slot.x == '0) ? MAX_DISP'(1) : {window_valid[row][MAX_DISP-2:0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in.valid) begin
      slot_1 <= in.word.slot;
      left_1 <= in.word.left;
    end
  end

  // ---------------------------------------------------------------------------
  // Group select and difference bits
  // ---------------------------------------------------------------------------
  sgm_slot_t                slot_2;
  lane_census_t             diff_2;
  logic         [Lanes-1:0] outside_2;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      slot_2 <= slot_1;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        diff_2[lane] <= '0;
        outside_2[lane] <= 1'b1;
        for (int unsigned group = 0; group < MaxGroups; group++) begin
          if (slot_1.group == GroupW'(group)) begin
            diff_2[lane]    <= left_1 ^ window[slot_1.row_b][Lanes*group+lane];
            outside_2[lane] <= !window_valid[slot_1.row_b][Lanes*group+lane];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Popcount of 6-bit chunks
  // ---------------------------------------------------------------------------
  sgm_slot_t                slot_3;
  lane_chunks_t             chunks_3;
  logic         [Lanes-1:0] outside_3;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      slot_3    <= slot_2;
      outside_3 <= outside_2;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          chunks_3[lane][chunk] <= ChunkW'($countones(diff_2[lane][chunk*ChunkBits+:ChunkBits]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Two sums of four chunks
  // ---------------------------------------------------------------------------
  sgm_slot_t                slot_4;
  lane_halves_t             halves_4;
  logic         [Lanes-1:0] outside_4;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      slot_4    <= slot_3;
      outside_4 <= outside_3;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          halves_4[lane][half] <= (HalfW'(chunks_3[lane][4*half]) + HalfW'(chunks_3[lane][4*half+1])) +
              (HalfW'(chunks_3[lane][4*half+2]) + HalfW'(chunks_3[lane][4*half+3]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cost, 48 where x - d < 0
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      out.word.slot <= slot_4;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        out.word.cost[lane] <= outside_4[lane] ? CostW'(CostMax) :
            CostW'(halves_4[lane][0]) + CostW'(halves_4[lane][1]);
      end
    end
  end

endmodule
