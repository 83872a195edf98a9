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
    input logic                  take,
    input logic                  busy,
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
    end else if (take) begin
      job_open_q <= 1'b1;
    end else if (cpl_valid) begin
      job_open_q <= 1'b0;
    end
  end

  a_take_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !job_open_q && !busy);

  a_one_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid |-> job_open_q && !take);

  a_busy_while_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_open_q && !cpl_valid |-> busy);

  a_not_busy_at_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid |-> !busy);

  a_fail_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail |-> busy);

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

  a_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start && (cfg.kind != PassNone) && ($past(
      cfg.kind
  ) != PassNone) |-> $stable(
      cfg
  ));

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
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(cmd_valid[c]) |-> !stop);

    a_window_covers_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid[c] |-> (cmd_payload[c].win_lo == cmd_payload[c].base)
        && (cmd_payload[c].win_hi > {1'b0, cmd_payload[c].base}));
  end

endmodule

bind sgof_seq sgof_seq_chk u_sgof_seq_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .take       (take),
    .busy       (busy),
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
