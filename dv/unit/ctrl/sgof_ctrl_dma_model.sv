// =============================================================================
// sgof_ctrl_dma_model.sv : command responder standing in for sgof_dma
// =============================================================================

module sgof_ctrl_dma_model
  import sgof_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sgof_dma_ctl_if.dma ctl,
    sgof_dma_cmd_if.dma rd0_cmd,
    sgof_dma_cmd_if.dma rd1_cmd,
    sgof_dma_cmd_if.dma wr0_cmd,
    sgof_dma_cmd_if.dma wr1_cmd,
    sgof_dma_cmd_if.dma wr2_cmd,
    sgof_dma_cmd_if.dma fill_cmd,

    // Behaviour, set by the testbench
    input logic                    random_ready_i,
    input logic                    block_ready_i,
    input int unsigned             done_delay_max_i,
    input logic                    hold_done_i,
    input int unsigned             drain_cycles_i,
    input logic                    err_inject_i,
    input dma_err_e                err_kind_i,
    input logic        [AddrW-1:0] err_addr_i
);

  localparam int unsigned NumCh = 6;
  localparam int unsigned ChFill = 5;

  logic        [NumCh-1:0] valid;
  logic        [NumCh-1:0] ready;
  logic        [NumCh-1:0] done_q;
  logic        [NumCh-1:0] active_q;
  logic        [NumCh-1:0] ready_roll_q;
  int unsigned             countdown_q  [NumCh];
  int unsigned             drain_q;
  logic                    stop_q;

  assign valid = {fill_cmd.valid, wr2_cmd.valid, wr1_cmd.valid, wr0_cmd.valid, rd1_cmd.valid, rd0_cmd.valid};

  // A channel takes a command only when it has none and no stop is raised,
  // except the fill port, which replaces its command at any time.
  always_comb begin
    for (int c = 0; c < NumCh; c++) begin
      ready[c] = (c == ChFill || !active_q[c]) && !ctl.stop && !block_ready_i
          && (!random_ready_i || ready_roll_q[c]);
    end
  end

  assign rd0_cmd.ready  = ready[0];
  assign rd1_cmd.ready  = ready[1];
  assign wr0_cmd.ready  = ready[2];
  assign wr1_cmd.ready  = ready[3];
  assign wr2_cmd.ready  = ready[4];
  assign fill_cmd.ready = ready[5];

  assign rd0_cmd.done   = done_q[0];
  assign rd1_cmd.done   = done_q[1];
  assign wr0_cmd.done   = done_q[2];
  assign wr1_cmd.done   = done_q[3];
  assign wr2_cmd.done   = done_q[4];
  assign fill_cmd.done  = done_q[5];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q       <= '0;
      active_q     <= '0;
      ready_roll_q <= '1;
      drain_q      <= 0;
      stop_q       <= 1'b0;
      for (int c = 0; c < NumCh; c++) begin
        countdown_q[c] <= 0;
      end
    end else begin
      done_q <= '0;
      for (int c = 0; c < NumCh; c++) begin
        ready_roll_q[c] <= ($urandom_range(3) != 0);
      end

      for (int c = 0; c < NumCh; c++) begin
        if (valid[c] && ready[c]) begin
          active_q[c]    <= 1'b1;
          countdown_q[c] <= 1 + $urandom_range(done_delay_max_i);
        end else if (ctl.stop) begin
          active_q[c] <= 1'b0;
        end else if (active_q[c] && c != ChFill) begin
          if (countdown_q[c] > 0) begin
            countdown_q[c] <= countdown_q[c] - 1;
          end else if (!hold_done_i) begin
            active_q[c] <= 1'b0;
            done_q[c]   <= 1'b1;
          end
        end
      end

      // Outstanding bursts of a stopped job take a while to return
      stop_q <= ctl.stop;
      if (ctl.stop && !stop_q) begin
        drain_q <= drain_cycles_i;
      end else if (drain_q > 0) begin
        drain_q <= drain_q - 1;
      end
    end
  end

  assign ctl.idle      = ((active_q & ~(NumCh'(1) << ChFill)) == '0) && (drain_q == 0)
      && !(ctl.stop && !stop_q && drain_cycles_i != 0);
  assign ctl.err_valid = err_inject_i;
  assign ctl.err_kind = err_kind_i;
  assign ctl.err_addr = err_addr_i;

endmodule
