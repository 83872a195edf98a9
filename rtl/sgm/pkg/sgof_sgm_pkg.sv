// =============================================================================
// sgof_sgm_pkg.sv : stereo engine widths, types and register map
// =============================================================================

package sgof_sgm_pkg;

  import sgof_pkg::DimW;
  import sgof_pkg::AddrW;
  import sgof_pkg::result_e;

  // ---------------------------------------------------------------------------
  // Build defaults
  // ---------------------------------------------------------------------------
  localparam int unsigned SgmDefaultMaxWidth = 1280;
  localparam int unsigned SgmDefaultMaxDisp  = 128;

  // ---------------------------------------------------------------------------
  // Datapath formats
  // ---------------------------------------------------------------------------
  localparam int unsigned Lanes        = 16;  // disparities per slot
  localparam int unsigned LaneW        = 4;
  localparam int unsigned CensusRadius = 3;
  localparam int unsigned CensusW      = 48;
  localparam int unsigned CostW        = 6;
  localparam int unsigned CostMax      = 48;
  localparam int unsigned PathW        = 8;  // L_r, 0 to 48 + P2
  localparam int unsigned SumW         = 10;  // S, 0 to 700
  localparam int unsigned PenaltyW     = 7;
  localparam int unsigned DispW        = 8;  // NDISP, 32 to 128
  localparam int unsigned DispIdxW     = 7;  // disparity, 0 to 127
  localparam int unsigned GroupW       = 3;  // group of 16 disparities, 0 to 7
  localparam int unsigned GroupsW      = 4;  // G = NDISP / 16, 2 to 8
  localparam int unsigned SubFracW     = 4;  // output fraction, 1/16 px
  localparam int unsigned OutWordW     = 16;
  localparam int unsigned LrMaxW       = 2;
  localparam int unsigned MinDisp      = 32;
  localparam int unsigned MinHeight    = 8;
  localparam int unsigned Skew         = 8;  // K: pixels by which row B trails row A

  localparam logic [OutWordW-1:0] InvalidWord = 16'hFFFF;

  typedef logic [CensusW-1:0] census_t;
  typedef logic [Lanes-1:0][CostW-1:0] cost_vec_t;
  typedef logic [Lanes-1:0][PathW-1:0] path_vec_t;
  typedef logic [Lanes-1:0][SumW-1:0] sum_vec_t;

  // ---------------------------------------------------------------------------
  // Job configuration, held by the sequencer for the whole job
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DimW-1:0]     width;
    logic [DimW-1:0]     height;
    logic [DispW-1:0]    ndisp;
    logic [GroupsW-1:0]  groups;  // NDISP / 16
    logic [PenaltyW-1:0] p1;
    logic [PenaltyW-1:0] p2;
    logic                lr_en;
    logic [LrMaxW-1:0]   lr_max;
  } sgm_cfg_t;

  // ---------------------------------------------------------------------------
  // Slot tag: one group of 16 disparities of one pixel
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              row_b;  // second row of the pair (odd y)
    logic [DimW-1:0]   x;
    logic [GroupW-1:0] group;
    logic              first;  // group 0 of the pixel
    logic              last;  // group G-1 of the pixel
    logic              top_row;  // y = 0, no neighbour above
    logic              last_col;  // x = width - 1
  } sgm_slot_t;

  typedef struct packed {
    sgm_slot_t slot;
    census_t   left;  // left descriptor at (x, y)
    census_t   right;  // right descriptor at (x, y)
  } sgm_census_word_t;

  typedef struct packed {
    sgm_slot_t slot;
    cost_vec_t cost;  // lane j: C(x, y, 16 group + j)
  } sgm_cost_word_t;

  typedef struct packed {
    sgm_slot_t slot;
    sum_vec_t  sum;  // lane j: S(x, y, 16 group + j)
  } sgm_sum_word_t;

  // ---------------------------------------------------------------------------
  // Descriptor and completion
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AddrW-1:0]    left_base;
    logic [AddrW-1:0]    left_stride;
    logic [AddrW-1:0]    right_base;
    logic [AddrW-1:0]    right_stride;
    logic [AddrW-1:0]    out_base;
    logic [AddrW-1:0]    out_stride;
    logic [15:0]         width;
    logic [15:0]         height;
    logic [DispW-1:0]    ndisp;
    logic [PenaltyW-1:0] p1;
    logic [PenaltyW-1:0] p2;
    logic [LrMaxW-1:0]   lr_max;
    logic                lr_en;
    logic [15:0]         tag;
  } sgm_desc_t;

  typedef struct packed {
    logic [15:0]      tag;
    result_e          result;
    logic [AddrW-1:0] fail_addr;
    logic [31:0]      cycles;
  } sgm_cpl_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam int unsigned SgmRegAddrW = 8;

  localparam logic [SgmRegAddrW-1:0] SgmRegId          = 8'h00;
  localparam logic [SgmRegAddrW-1:0] SgmRegConfig      = 8'h04;
  localparam logic [SgmRegAddrW-1:0] SgmRegCtrl        = 8'h08;
  localparam logic [SgmRegAddrW-1:0] SgmRegStatus      = 8'h0C;
  localparam logic [SgmRegAddrW-1:0] SgmRegSticky      = 8'h10;
  localparam logic [SgmRegAddrW-1:0] SgmRegIrqStatus   = 8'h14;
  localparam logic [SgmRegAddrW-1:0] SgmRegIrqEnable   = 8'h18;
  localparam logic [SgmRegAddrW-1:0] SgmRegCplInfo     = 8'h20;
  localparam logic [SgmRegAddrW-1:0] SgmRegCplAddr     = 8'h24;
  localparam logic [SgmRegAddrW-1:0] SgmRegCplCycles   = 8'h28;
  localparam logic [SgmRegAddrW-1:0] SgmRegCplPop      = 8'h2C;
  localparam logic [SgmRegAddrW-1:0] SgmRegLeftBase    = 8'h40;
  localparam logic [SgmRegAddrW-1:0] SgmRegLeftStride  = 8'h44;
  localparam logic [SgmRegAddrW-1:0] SgmRegRightBase   = 8'h48;
  localparam logic [SgmRegAddrW-1:0] SgmRegRightStride = 8'h4C;
  localparam logic [SgmRegAddrW-1:0] SgmRegOutBase     = 8'h50;
  localparam logic [SgmRegAddrW-1:0] SgmRegOutStride   = 8'h54;
  localparam logic [SgmRegAddrW-1:0] SgmRegSize        = 8'h58;
  localparam logic [SgmRegAddrW-1:0] SgmRegMatch       = 8'h5C;
  localparam logic [SgmRegAddrW-1:0] SgmRegTag         = 8'h60;

  localparam logic [31:0] SgmIdValue = 32'h5347_534D;

  // CTRL bits
  localparam int unsigned SgmCtrlPush  = 0;
  localparam int unsigned SgmCtrlAbort = 1;

  // IRQ bits
  localparam int unsigned SgmIrqDone  = 0;
  localparam int unsigned SgmIrqError = 1;
  localparam int unsigned SgmIrqAbort = 2;

  // MATCH fields
  localparam int unsigned MatchNdispLsb = 0;
  localparam int unsigned MatchP1Lsb    = 8;
  localparam int unsigned MatchP2Lsb    = 16;
  localparam int unsigned MatchLrMaxLsb = 24;
  localparam int unsigned MatchLrEnBit  = 28;

  localparam int unsigned SgmQueueDepth = 4;
  localparam int unsigned SgmCplDepth   = 5;

endpackage
