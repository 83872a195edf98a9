// =============================================================================
// sgof_sgm_formal_head.sv : slot schedule of one job for the proofs
// =============================================================================

// Step s carries A pixel s and B pixel s - K, each half as G slots in
// consecutive clocks. Idle clocks fall only between steps.
module sgof_sgm_formal_head
  import sgof_pkg::DimW;
  import sgof_sgm_pkg::*;
#(
    parameter  int unsigned WIDTH    = 32,
    parameter  int unsigned NDISP    = 32,
    parameter  bit          JOB_END  = 1'b1,                          // cover the end of a job of each height
    localparam int unsigned Groups   = NDISP / Lanes,
    localparam int unsigned Phases   = 2 * Groups,
    localparam int unsigned PhaseW   = $clog2(Phases),
    localparam int unsigned StepW    = $clog2(5 * WIDTH + Skew + 1),
    localparam int unsigned SlotNumW = StepW + $clog2(Groups) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic flush_i,
    input logic tall_i,   // height 9, else 8
    input logic gap_i,    // idle clock if a step could begin

    output logic                     busy_o,
    output logic                     tall_o,
    output logic                     valid_o,
    output sgm_slot_t                slot_o,
    output logic      [   StepW-1:0] pixel_o,    // in the sequence of the slot's row kind
    output logic      [SlotNumW-1:0] a_slots_o,  // slots sent before this clock
    output logic      [SlotNumW-1:0] b_slots_o,
    output logic      [SlotNumW-1:0] time_o      // slot clocks of the job so far, idle clocks left out
);

  logic [ StepW-1:0] step_q;
  logic [PhaseW-1:0] phase_q;
  logic              stepping_q;
  logic              busy_q;
  logic              tall_q;
  logic [ StepW-1:0] a_pixels;
  logic [ StepW-1:0] b_pixels;
  logic [ StepW-1:0] steps;
  logic              emitting;
  logic [PhaseW-1:0] phase;
  logic              half_b;
  logic              a_live;
  logic              b_live;
  logic [GroupW-1:0] group;

  assign a_pixels        = StepW'(tall_q ? 5 * WIDTH : 4 * WIDTH);
  assign b_pixels        = StepW'(4 * WIDTH);
  assign steps           = (a_pixels > b_pixels + StepW'(Skew)) ? a_pixels : b_pixels + StepW'(Skew);

  assign emitting        = busy_q && (stepping_q || (!gap_i && (step_q < steps)));
  assign phase           = stepping_q ? phase_q : '0;
  assign half_b          = (32'(phase) >= Groups);
  assign a_live          = step_q < a_pixels;
  assign b_live          = (step_q >= StepW'(Skew)) && (step_q - StepW'(Skew) < b_pixels);
  assign group           = GroupW'(half_b ? 32'(phase) - Groups : 32'(phase));

  // ---------------------------------------------------------------------------
  // Slot
  // ---------------------------------------------------------------------------
  assign busy_o          = busy_q;
  assign tall_o          = tall_q;
  assign valid_o         = emitting && (half_b ? b_live : a_live);
  assign pixel_o         = half_b ? step_q - StepW'(Skew) : step_q;
  assign slot_o.row_b    = half_b;
  assign slot_o.x        = DimW'(32'(pixel_o) % WIDTH);
  assign slot_o.group    = group;
  assign slot_o.first    = (group == '0);
  assign slot_o.last     = (32'(group) == Groups - 1);
  assign slot_o.top_row  = !half_b && (32'(pixel_o) < WIDTH);
  assign slot_o.last_col = (32'(pixel_o) % WIDTH) == WIDTH - 1;

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q     <= 1'b0;
      stepping_q <= 1'b0;
      phase_q    <= '0;
      step_q     <= '0;
    end else if (start_i) begin
      busy_q     <= 1'b1;
      stepping_q <= 1'b0;
      phase_q    <= '0;
      step_q     <= '0;
    end else if (emitting) begin
      if (32'(phase) == Phases - 1) begin
        stepping_q <= 1'b0;
        step_q     <= step_q + 1'b1;
      end else begin
        stepping_q <= 1'b1;
        phase_q    <= phase + 1'b1;
      end
    end else if (busy_q && !stepping_q && (step_q == steps)) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tall_q <= 1'b0;
    end else if (start_i) begin
      tall_q <= tall_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots sent per row kind
  // ---------------------------------------------------------------------------
  logic [ StepW-1:0] a_done;
  logic [ StepW-1:0] b_done;
  logic [PhaseW-1:0] a_phase;
  logic [PhaseW-1:0] b_phase;

  assign a_done    = a_live ? step_q : a_pixels;
  assign b_done    = (step_q < StepW'(Skew)) ? '0 : (b_live ? step_q - StepW'(Skew) : b_pixels);
  assign a_phase   = (stepping_q && a_live) ? ((32'(phase_q) < Groups) ? phase_q : PhaseW'(Groups)) : '0;
  assign b_phase   = (stepping_q && b_live && (32'(phase_q) > Groups)) ? phase_q - PhaseW'(Groups) : '0;
  assign a_slots_o = SlotNumW'(32'(a_done) * Groups + 32'(a_phase));
  assign b_slots_o = SlotNumW'(32'(b_done) * Groups + 32'(b_phase));
  assign time_o    = SlotNumW'(32'(step_q) * Phases + 32'(phase));

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (busy_q || !stepping_q);
      assert (step_q <= steps);
      assert (!stepping_q || (step_q < steps));
      assert (32'(phase_q) < Phases);
      assert (busy_q || (step_q == '0) || (step_q == steps));
    end
  end

  // ---------------------------------------------------------------------------
  // Job end and row-pair transitions reached
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (valid_o && half_b && (32'(pixel_o) == WIDTH) && slot_o.last);
      if (JOB_END) begin
        cover (busy_q && !stepping_q && (step_q == steps) && tall_q);
        cover (busy_q && !stepping_q && (step_q == steps) && !tall_q);
      end
    end
  end

endmodule
