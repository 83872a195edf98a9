// =============================================================================
// sgof_warp_pkg.sv : warp unit widths and internal records
// =============================================================================

package sgof_warp_pkg;

  import sgof_pkg::*;

  // ---------------------------------------------------------------------------
  // Cache geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned SlotW = 3;  // row slot = row mod 8
  localparam int unsigned Slots = 1 << SlotW;
  localparam int unsigned LineShift = 6;  // 64-byte lines
  localparam int unsigned WordShift = 4;  // 16-byte words
  localparam int unsigned ByteW = DimW + 1;  // byte column of a texel in its row
  localparam int unsigned LineColW = ByteW - LineShift;
  localparam int unsigned NumBanks = 4;  // row parity x word parity
  localparam int unsigned BankSelW = 2;

  // ---------------------------------------------------------------------------
  // Queues and counters
  // ---------------------------------------------------------------------------
  localparam int unsigned LatDepth = 128;  // latency FIFO
  localparam int unsigned OutDepth = 8;  // result FIFO, covers the interpolation pipeline
  localparam int unsigned FillDepth = 4;  // fill requests waiting for the port
  localparam int unsigned TrackDepth = 16;  // fills issued and not yet written
  localparam int unsigned SeqW = 16;  // request sequence numbers
  localparam int unsigned FillSeqW = 12;  // fill sequence numbers

  // ---------------------------------------------------------------------------
  // Datapath widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ColSumW = FlowW + 1;  // two coarse rows
  localparam int unsigned SumW = FlowW + 2;  // four coarse samples
  localparam int unsigned PosW = DimW + FlowFrac + 2;  // x * 128 + wu
  localparam int unsigned IndexW = PosW - FlowFrac;
  localparam int unsigned WeightW = 2 * FracW + 1;  // up to 128 * 128
  localparam int unsigned ProductW = WeightW + SampleW;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DimW-1:0]        x;
    logic [DimW-1:0]        y;
    logic signed [SumW-1:0] sum_u;
    logic signed [SumW-1:0] sum_v;
  } warp_pix_t;

  typedef struct packed {
    flow_word_t       w;
    logic [FracW-1:0] fy;
    logic [FracW-1:0] fx;
    logic             dy;  // yb = ya + dy
    logic [DimW-1:0]  ya;
    logic             dx;  // xb = xa + dx
    logic [DimW-1:0]  xa;
  } warp_pos_t;

  typedef struct packed {
    logic [FillSeqW-1:0] need;     // fills that must be written first
    flow_word_t          w;
    logic [FracW-1:0]    fy;
    logic [FracW-1:0]    fx;
    logic                wide;     // 16-bit texels
    logic [SlotW-1:0]    yb_slot;
    logic [SlotW-1:0]    ya_slot;
    logic [ByteW-1:0]    xb;       // byte columns
    logic [ByteW-1:0]    xa;
  } warp_req_t;

  typedef struct packed {
    logic [2:0]          beats;
    logic [LineColW-1:0] line;
    logic [DimW-1:0]     row;
  } fill_entry_t;

endpackage
