// =============================================================================
// sgof_seq_chk.sv : job, pass and drain assertions
// =============================================================================

module sgof_seq_chk
  import sgof_pkg::*;
#(
    localparam int unsigned NumCh = 6
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_start,
    input logic                  idle_state,
    input logic                  completing,
    input logic                  fail_taken,
    input logic                  busy,
    input logic                  abort,
    input logic                  failed,
    input logic                  err_valid,
    input logic                  fail,
    input logic                  cpl_valid,
    input logic                  start,
    input logic                  flush,
    input pass_cfg_t             cfg,
    input logic                  stop,
    input logic                  idle,
    input logic      [NumCh-1:0] cmd_valid,
    input logic      [NumCh-1:0] cmd_ready,
    input logic      [NumCh-1:0] cmd_done,
    input dma_cmd_t  [NumCh-1:0] cmd_payload
);

  localparam int unsigned FillCh = NumCh - 1;

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  logic job_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (job_start) begin
      job_open_q <= 1'b1;
    end else if (cpl_valid) begin
      job_open_q <= 1'b0;
    end
  end

  // The register unit starts a job only after it has taken the record of the
  // last one, which is two cycles after the record leaves here.
  a_start_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start |-> !job_open_q && idle_state);

  a_start_after_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid |=> !job_start [* 2]);

  a_one_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid |-> job_open_q && !job_start);

  a_busy_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start |=> busy);

  // The record leaves in the cycle after the complete state
  a_busy_while_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_open_q && !cpl_valid |-> busy || completing);

  a_record_after_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) completing && !fail_taken |=> cpl_valid);

  a_not_busy_at_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid |-> !busy);

  a_fail_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail |-> job_open_q && !cpl_valid);

  // A failure raises stop in the next cycle, because the quiet window of the
  // interface datasheet leaves no cycle for an input register.
  a_error_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid && busy && !failed |=> stop && fail);

  a_abort_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort && (job_start || (busy && !failed)) |=> stop);

  a_late_abort_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort && !job_start && !busy |=> !stop);

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  logic [NumCh-1:0] outstanding_q;

  // A stop discards every command
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned c = 0; c < FillCh; c++) begin
        if (cmd_valid[c] && cmd_ready[c]) begin
          outstanding_q[c] <= 1'b1;
        end else if (cmd_done[c]) begin
          outstanding_q[c] <= 1'b0;
        end
      end
      outstanding_q[FillCh] <= 1'b0;
    end
  end

  a_passes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> (outstanding_q == '0));

  a_start_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> busy && (cfg.kind != PassNone) && !stop);

  a_none_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy |-> (cfg.kind == PassNone));

  // The configuration is loaded only with a start. Between starts only its
  // kind changes, to none at the end of a pass or at the flush. The cycle
  // after a reset looks back into it, so look-backs wait a cycle.
  pass_cfg_t cfg_rest;

  always_comb begin
    cfg_rest      = cfg;
    cfg_rest.kind = PassNone;
  end

  a_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && !start |-> $stable(cfg_rest) && ($stable(cfg.kind) || (cfg.kind == PassNone)));

  a_flush_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> stop && idle);

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  a_stop_until_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop && !idle |=> stop);

  a_stop_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop |-> busy);

  // ---------------------------------------------------------------------------
  // Command handshakes
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NumCh; c++) begin : g_channel
    // A command not yet taken is withdrawn when the job fails
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid[c] && !cmd_ready[c] |=> (cmd_valid[c] && $stable(
        cmd_payload[c]
    )) || (!cmd_valid[c] && stop));

    a_no_command_in_stop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $rose(cmd_valid[c]) |-> !stop);

    a_window_covers_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid[c] |-> (cmd_payload[c].win_lo == cmd_payload[c].base)
        && (cmd_payload[c].win_hi > {1'b0, cmd_payload[c].base}));
  end

endmodule

bind sgof_seq sgof_seq_chk u_sgof_seq_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_start  (start_in_q),
    .idle_state (state_q == SeqIdle),
    .completing (state_q == SeqComplete),
    .fail_taken (fail_taken_q),
    .busy       (busy),
    .abort      (job.abort_req),
    .failed     (failed_q || fail_taken_q),
    .err_valid  (dma_ctl.err_valid),
    .fail       (job.fail),
    .cpl_valid  (job.cpl_valid),
    .start      (pass.start),
    .flush      (pass.flush),
    .cfg        (pass.cfg),
    .stop       (dma_ctl.stop),
    .idle       (dma_ctl.idle),
    .cmd_valid  (cmd_valid_q),
    .cmd_ready  (cmd_ready),
    .cmd_done   (cmd_done),
    .cmd_payload(cmd_q)
);
