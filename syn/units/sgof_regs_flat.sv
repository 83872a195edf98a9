// =============================================================================
// sgof_regs_flat.sv : register unit with flat ports for layout
// =============================================================================

module sgof_regs_flat
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Job port
    output logic  job_start_o,
    output desc_t job_desc_o,
    output logic  job_abort_req_o,
    input  logic  job_fail_i,
    input  logic  job_cpl_valid_i,
    input  cpl_t  job_cpl_i,

    output logic irq_o
);

  sgof_job_if job ();

  assign job_start_o     = job.start;
  assign job_desc_o      = job.desc;
  assign job_abort_req_o = job.abort_req;
  assign job.fail        = job_fail_i;
  assign job.cpl_valid   = job_cpl_valid_i;
  assign job.cpl         = job_cpl_i;

  sgof_regs #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .job      (job),
      .irq_o    (irq_o)
  );

endmodule
