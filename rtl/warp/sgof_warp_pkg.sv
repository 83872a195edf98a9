// =============================================================================
// sgof_warp_pkg.sv : warp unit widths and internal records
// =============================================================================

package sgof_warp_pkg;

  import sgof_pkg::*;

  // ---------------------------------------------------------------------------
  // Cache geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned SlotW = 4;  // row slot = row mod 16
  localparam int unsigned Slots = 1 << SlotW;
  localparam int unsigned RowTagW = DimW - SlotW;
  localparam int unsigned LineShift = 6;  // 64-byte lines
  localparam int unsigned WordShift = 4;  // 16-byte words
  localparam int unsigned ByteW = DimW + 1;  // byte column of a texel in its row
  localparam int unsigned LineColW = ByteW - LineShift;
  localparam int unsigned WordColW = ByteW - WordShift;
  localparam int unsigned NumBanks = 4;  // row parity x word parity
  localparam int unsigned BankSelW = 2;
  localparam int unsigned Lines = 4;  // (ya, xa) (ya, xb) (yb, xa) (yb, xb)

  // ---------------------------------------------------------------------------
  // Queues and counters
  // ---------------------------------------------------------------------------
  localparam int unsigned LatDepth = 128;  // latency FIFO and side slots
  localparam int unsigned LatPtrW = $clog2(LatDepth);
  localparam int unsigned OutDepth = 8;  // result FIFO, covers the interpolation pipeline
  localparam int unsigned FillDepth = 4;  // fill requests waiting for the address pipeline
  localparam int unsigned TrackDepth = MaxFillOut;  // fills issued and not yet written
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
    logic [DimW-1:0]  yb;
    logic [DimW-1:0]  ya;
    logic [DimW-1:0]  xb;
    logic [DimW-1:0]  xa;
  } warp_pos_t;

  // Line i of a request: row ya for i < 2, yb above; column of xa for even i
  typedef struct packed {
    logic [FillSeqW-1:0] need;       // fills that must be written first
    logic [LatPtrW-1:0]  side_slot;
    logic [Lines-1:0]    side;       // line read from the side slot
    logic [Lines-1:0]    cached;     // line read from the cache, one queued reference
    flow_word_t          w;
    logic [FracW-1:0]    fy;
    logic [FracW-1:0]    fx;
    logic                wide;       // 16-bit texels
    logic [SlotW-1:0]    yb_slot;
    logic [SlotW-1:0]    ya_slot;
    logic [ByteW-1:0]    xb;         // byte columns
    logic [ByteW-1:0]    xa;
  } warp_req_t;

  // A line fill writes a cache line, a side fill the words of one line that
  // a single request reads.
  typedef struct packed {
    logic                side;
    logic [LatPtrW-1:0]  side_slot;
    logic [2:0]          beats;
    logic [WordColW-1:0] word;       // first word of the row
    logic [DimW-1:0]     row;
  } fill_entry_t;

  // Lines referenced by a retired request
  typedef struct packed {
    logic [Lines-1:0]    cached;
    logic [LineColW-1:0] col_b;
    logic [LineColW-1:0] col_a;
    logic [SlotW-1:0]    yb_slot;
    logic [SlotW-1:0]    ya_slot;
  } warp_retire_t;

endpackage
