// =============================================================================
// sgof_sgm_ctrl_dma_model.sv : command responder standing in for sgof_sgm_dma
// =============================================================================

module sgof_sgm_ctrl_dma_model
  import sgof_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sgof_dma_ctl_if.dma ctl,
    sgof_dma_cmd_if.dma left_cmd,
    sgof_dma_cmd_if.dma right_cmd,
    sgof_dma_cmd_if.dma even_cmd,
    sgof_dma_cmd_if.dma odd_cmd,

    // Behaviour, set by the testbench
    input logic                    random_ready_i,
    input logic                    block_ready_i,
    input int unsigned             done_delay_i,
    input int unsigned             done_jitter_i,
    input logic                    hold_done_i,
    input int unsigned             drain_cycles_i,
    input logic                    err_inject_i,
    input dma_err_e                err_kind_i,
    input logic        [AddrW-1:0] err_addr_i,

    // Bus error reported this many cycles after the last done of a job, 0 for none
    input int unsigned late_error_lag_i
);

  localparam int unsigned NumCh = 4;

  logic        [NumCh-1:0] valid;
  logic        [NumCh-1:0] ready;
  logic        [NumCh-1:0] done_q;
  logic        [NumCh-1:0] active_q;
  logic        [NumCh-1:0] ready_roll_q;
  int unsigned             countdown_q  [NumCh];
  int unsigned             drain_q;
  logic                    stop_q;
  int unsigned             late_q;
  logic        [NumCh-1:0] finish;

  assign valid = {odd_cmd.valid, even_cmd.valid, right_cmd.valid, left_cmd.valid};

  // A channel takes one command at a time and none under stop
  always_comb begin
    for (int c = 0; c < NumCh; c++) begin
      ready[c] = !active_q[c] && !ctl.stop && !block_ready_i && (!random_ready_i || ready_roll_q[c]);
    end
  end

  assign left_cmd.ready  = ready[0];
  assign right_cmd.ready = ready[1];
  assign even_cmd.ready  = ready[2];
  assign odd_cmd.ready   = ready[3];

  assign left_cmd.done   = done_q[0];
  assign right_cmd.done  = done_q[1];
  assign even_cmd.done   = done_q[2];
  assign odd_cmd.done    = done_q[3];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q       <= '0;
      active_q     <= '0;
      ready_roll_q <= '1;
      drain_q      <= 0;
      stop_q       <= 1'b0;
      late_q       <= 0;
      for (int c = 0; c < NumCh; c++) begin
        countdown_q[c] <= 0;
      end
    end else begin
      done_q <= '0;
      finish = '0;
      for (int c = 0; c < NumCh; c++) begin
        ready_roll_q[c] <= ($urandom_range(3) != 0);
      end

      for (int c = 0; c < NumCh; c++) begin
        if (valid[c] && ready[c]) begin
          active_q[c]    <= 1'b1;
          countdown_q[c] <= done_delay_i + $urandom_range(done_jitter_i);
        end else if (ctl.stop) begin
          active_q[c] <= 1'b0;
        end else if (active_q[c]) begin
          if (countdown_q[c] > 0) begin
            countdown_q[c] <= countdown_q[c] - 1;
          end else if (!hold_done_i) begin
            active_q[c] <= 1'b0;
            done_q[c]   <= 1'b1;
            finish[c] = 1'b1;
          end
        end
      end

      // The error of the last response follows the last done pulse
      if (late_q > 0) begin
        late_q <= late_q - 1;
      end else if (late_error_lag_i != 0 && finish != '0 && (active_q & ~finish) == '0 && !ctl.stop) begin
        late_q <= late_error_lag_i + 1;
      end

      // Bursts still outstanding at the stop take a while to return
      stop_q <= ctl.stop;
      if (ctl.stop && !stop_q) begin
        drain_q <= drain_cycles_i;
      end else if (drain_q > 0) begin
        drain_q <= drain_q - 1;
      end
    end
  end

  assign ctl.idle      = (active_q == '0) && (drain_q == 0) && !(ctl.stop && !stop_q && drain_cycles_i != 0);
  assign ctl.err_valid = err_inject_i || (late_q == 1);
  assign ctl.err_kind  = err_inject_i ? err_kind_i : DmaErrBus;
  assign ctl.err_addr  = err_inject_i ? err_addr_i : 32'h3000_0F00;

endmodule
