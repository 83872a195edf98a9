// =============================================================================
// sgof_sgm_seq_chk.sv : stereo job, command and drain assertions
// =============================================================================

module sgof_sgm_seq_chk
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    localparam int unsigned NumCh = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 job_start,
    input logic                 idle_state,
    input logic                 open_to_fail,
    input logic                 abort_req,
    input logic                 err_valid,
    input logic                 cpl_valid,
    input result_e              cpl_result,
    input logic                 ctl_start,
    input logic                 flush,
    input sgm_cfg_t             cfg,
    input logic                 stop,
    input logic                 idle,
    input logic     [NumCh-1:0] cmd_valid,
    input logic     [NumCh-1:0] cmd_ready,
    input dma_cmd_t [NumCh-1:0] cmd_payload
);

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  logic             job_open_q;
  logic [NumCh-1:0] taken_q;
  logic             any_command_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_open_q    <= 1'b0;
      taken_q       <= '0;
      any_command_q <= 1'b0;
    end else if (job_start) begin
      job_open_q    <= 1'b1;
      taken_q       <= '0;
      any_command_q <= 1'b0;
    end else begin
      if (cpl_valid) begin
        job_open_q <= 1'b0;
      end
      taken_q       <= taken_q | (cmd_valid & cmd_ready);
      any_command_q <= any_command_q || (cmd_valid != '0);
    end
  end

  a_start_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start |-> !job_open_q && idle_state);

  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid |-> job_open_q && !job_start);

  a_invalid_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid && (cpl_result == ResInvalid) |-> !any_command_q && (cmd_valid == '0));

  a_command_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid != '0 |-> job_open_q);

  // ---------------------------------------------------------------------------
  // Datapath start
  // ---------------------------------------------------------------------------
  a_start_after_commands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_start |-> (taken_q == '1) && (cmd_valid == '0) && !stop && job_open_q);

  // The cycle after a reset looks back into it, so look-backs wait a cycle
  a_cfg_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && !$stable(cfg) |-> ctl_start);

  a_flush_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> stop && idle && job_open_q);

  // ---------------------------------------------------------------------------
  // Failure and drain
  // ---------------------------------------------------------------------------
  a_error_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid && open_to_fail |=> stop);

  a_abort_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_req && (job_start || open_to_fail) |=> stop);

  a_stop_until_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop && !idle |=> stop);

  a_stop_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop |-> job_open_q && !cpl_valid);

  a_record_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $fell(stop) |-> cpl_valid);

  // ---------------------------------------------------------------------------
  // Command handshakes
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NumCh; c++) begin : g_channel
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid[c] && !cmd_ready[c] |=> (cmd_valid[c] && $stable(
        cmd_payload[c]
    )) || (!cmd_valid[c] && stop));

    a_no_command_in_stop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid[c] |-> !stop);

    a_one_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid[c] |-> !taken_q[c]);

    a_window_covers_command :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid[c] |-> (cmd_payload[c].win_lo <= cmd_payload[c].base)
        && (cmd_payload[c].win_hi > {1'b0, cmd_payload[c].base}));
  end

endmodule

bind sgof_sgm_seq sgof_sgm_seq_chk u_sgof_sgm_seq_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_start   (job.start),
    .idle_state  (state_q == SeqIdle),
    .open_to_fail(open_to_fail),
    .abort_req   (job.abort_req),
    .err_valid   (dma.err_valid),
    .cpl_valid   (job.cpl_valid),
    .cpl_result  (job.cpl.result),
    .ctl_start   (ctl.start),
    .flush       (ctl.flush),
    .cfg         (ctl.cfg),
    .stop        (dma.stop),
    .idle        (dma.idle),
    .cmd_valid   (cmd_valid_q),
    .cmd_ready   (cmd_ready),
    .cmd_payload (cmd)
);
