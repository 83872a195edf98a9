// =============================================================================
// sgof_seq_flat.sv : sequencer with flat ports for layout
// =============================================================================

module sgof_seq_flat
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned PYR_LEVELS = DefaultPyrLevels
) (
    input logic clk_i,
    input logic rst_ni,

    // Job port
    input  logic  job_start_i,
    input  desc_t job_desc_i,
    input  logic  job_abort_req_i,
    output logic  job_fail_o,
    output logic  job_cpl_valid_o,
    output cpl_t  job_cpl_o,

    // Pass control
    output logic      pass_start_o,
    output logic      pass_flush_o,
    output pass_cfg_t pass_cfg_o,

    // DMA control
    output logic                 dma_stop_o,
    input  logic                 dma_idle_i,
    input  logic                 dma_err_valid_i,
    input  dma_err_e             dma_err_kind_i,
    input  logic     [AddrW-1:0] dma_err_addr_i,

    // DMA commands
    output logic     rd0_cmd_valid_o,
    output dma_cmd_t rd0_cmd_o,
    input  logic     rd0_cmd_ready_i,
    input  logic     rd0_cmd_done_i,
    output logic     rd1_cmd_valid_o,
    output dma_cmd_t rd1_cmd_o,
    input  logic     rd1_cmd_ready_i,
    input  logic     rd1_cmd_done_i,
    output logic     wr0_cmd_valid_o,
    output dma_cmd_t wr0_cmd_o,
    input  logic     wr0_cmd_ready_i,
    input  logic     wr0_cmd_done_i,
    output logic     wr1_cmd_valid_o,
    output dma_cmd_t wr1_cmd_o,
    input  logic     wr1_cmd_ready_i,
    input  logic     wr1_cmd_done_i,
    output logic     wr2_cmd_valid_o,
    output dma_cmd_t wr2_cmd_o,
    input  logic     wr2_cmd_ready_i,
    input  logic     wr2_cmd_done_i,
    output logic     fill_cmd_valid_o,
    output dma_cmd_t fill_cmd_o,
    input  logic     fill_cmd_ready_i,
    input  logic     fill_cmd_done_i
);

  sgof_job_if job ();
  sgof_pass_if pass ();
  sgof_dma_ctl_if dma_ctl ();
  sgof_dma_cmd_if rd0_cmd ();
  sgof_dma_cmd_if rd1_cmd ();
  sgof_dma_cmd_if wr0_cmd ();
  sgof_dma_cmd_if wr1_cmd ();
  sgof_dma_cmd_if wr2_cmd ();
  sgof_dma_cmd_if fill_cmd ();

  // Job port
  assign job.start         = job_start_i;
  assign job.desc          = job_desc_i;
  assign job.abort_req     = job_abort_req_i;
  assign job_fail_o        = job.fail;
  assign job_cpl_valid_o   = job.cpl_valid;
  assign job_cpl_o         = job.cpl;

  // Pass control
  assign pass_start_o      = pass.start;
  assign pass_flush_o      = pass.flush;
  assign pass_cfg_o        = pass.cfg;

  // DMA control
  assign dma_stop_o        = dma_ctl.stop;
  assign dma_ctl.idle      = dma_idle_i;
  assign dma_ctl.err_valid = dma_err_valid_i;
  assign dma_ctl.err_kind  = dma_err_kind_i;
  assign dma_ctl.err_addr  = dma_err_addr_i;

  // DMA commands
  assign rd0_cmd_valid_o   = rd0_cmd.valid;
  assign rd0_cmd_o         = rd0_cmd.cmd;
  assign rd0_cmd.ready     = rd0_cmd_ready_i;
  assign rd0_cmd.done      = rd0_cmd_done_i;
  assign rd1_cmd_valid_o   = rd1_cmd.valid;
  assign rd1_cmd_o         = rd1_cmd.cmd;
  assign rd1_cmd.ready     = rd1_cmd_ready_i;
  assign rd1_cmd.done      = rd1_cmd_done_i;
  assign wr0_cmd_valid_o   = wr0_cmd.valid;
  assign wr0_cmd_o         = wr0_cmd.cmd;
  assign wr0_cmd.ready     = wr0_cmd_ready_i;
  assign wr0_cmd.done      = wr0_cmd_done_i;
  assign wr1_cmd_valid_o   = wr1_cmd.valid;
  assign wr1_cmd_o         = wr1_cmd.cmd;
  assign wr1_cmd.ready     = wr1_cmd_ready_i;
  assign wr1_cmd.done      = wr1_cmd_done_i;
  assign wr2_cmd_valid_o   = wr2_cmd.valid;
  assign wr2_cmd_o         = wr2_cmd.cmd;
  assign wr2_cmd.ready     = wr2_cmd_ready_i;
  assign wr2_cmd.done      = wr2_cmd_done_i;
  assign fill_cmd_valid_o  = fill_cmd.valid;
  assign fill_cmd_o        = fill_cmd.cmd;
  assign fill_cmd.ready    = fill_cmd_ready_i;
  assign fill_cmd.done     = fill_cmd_done_i;

  sgof_seq #(
      .MAX_WIDTH (MAX_WIDTH),
      .NUM_STAGES(NUM_STAGES),
      .PYR_LEVELS(PYR_LEVELS)
  ) u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .job     (job),
      .pass    (pass),
      .dma_ctl (dma_ctl),
      .rd0_cmd (rd0_cmd),
      .rd1_cmd (rd1_cmd),
      .wr0_cmd (wr0_cmd),
      .wr1_cmd (wr1_cmd),
      .wr2_cmd (wr2_cmd),
      .fill_cmd(fill_cmd)
  );

endmodule
