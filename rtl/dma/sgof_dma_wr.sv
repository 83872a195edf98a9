// =============================================================================
// sgof_dma_wr.sv : 2-D write channel, element buffer and packer
// =============================================================================

// Elements that arrive while the channel has no command, or while it is
// stopping, are dropped without a credit, because the datapath may still
// flush beats into it before the sequencer clears it.
module sgof_dma_wr
  import sgof_pkg::*;
#(
    parameter int unsigned BeatBufBeats = 32,
    localparam int unsigned BeatsW = $clog2(MaxBurst + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,

    sgof_dma_cmd_if.dma cmd,
    sgof_wr_if.dst      in,

    // Burst request
    output logic              aw_valid_o,
    input  logic              aw_grant_i,
    output logic [ AddrW-1:0] aw_addr_o,
    output logic [BeatsW-1:0] aw_beats_o,
    output logic              aw_last_o,

    // Write beats
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,

    // Write response of one of this channel's bursts
    input logic b_valid_i,
    input logic b_last_i,

    // Errors
    output logic             win_err_o,
    output logic [AddrW-1:0] win_addr_o,

    output logic busy_o
);

  localparam int unsigned ElemSpaceW = $clog2(WrCredits + 1);
  localparam int unsigned BeatSpaceW = $clog2(BeatBufBeats + 1);
  localparam int unsigned OutW = $clog2(MaxWrOut + 1);
  localparam int unsigned BeatW = AxiStrbW + AxiDataW;

  logic                        accept;
  logic                        empty_cmd;
  logic                        active;
  logic                        discard;
  logic                        discard_done;
  logic                        blocked;
  logic                        done;
  logic                        packing;

  logic       [      OutW-1:0] outstanding;

  logic                        gen_valid;
  logic                        gen_ready;
  logic       [     AddrW-1:0] gen_addr;
  logic       [    BeatsW-1:0] gen_beats;
  logic                        gen_last;
  logic                        gen_inside;
  logic                        gen_fail;

  // Element buffer
  logic                        elem_push;
  logic       [     ElemW-1:0] elem_in;
  logic       [ElemSpaceW-1:0] elem_space;
  logic                        elem_valid;
  logic       [     ElemW-1:0] elem_data;
  logic                        elem_release;
  logic                        elem_open;
  logic                        elem_arrived;
  logic                        elem_kept;
  logic                        elem_taken;

  // Packer
  logic       [      DimW-1:0] last_col;
  logic       [      DimW-1:0] last_row;
  logic       [           3:0] last_pos;
  elem_size_e                  esize;
  logic       [      DimW-1:0] col;
  logic       [      DimW-1:0] row;
  logic       [           3:0] pos;
  logic       [  AxiDataW-1:0] beat_data;
  logic       [  AxiStrbW-1:0] beat_strb;
  logic                        take;
  logic                        row_end;
  logic                        beat_write;
  logic       [  AxiStrbW-1:0] lane_mask;
  logic       [  AxiDataW-1:0] bit_mask;
  logic       [  AxiDataW-1:0] replicated;
  logic       [  AxiDataW-1:0] merged_data;
  logic       [  AxiStrbW-1:0] merged_strb;

  // Beat buffer
  logic       [BeatSpaceW-1:0] beat_space;
  logic       [BeatSpaceW-1:0] beats_ready;
  logic       [     BeatW-1:0] w_entry;

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  assign cmd.ready = !active && !discard && !stop_i;
  assign cmd.done  = done;
  assign accept    = cmd.valid && cmd.ready;
  assign empty_cmd = (cmd.cmd.rows == '0) || (cmd.cmd.row_len == '0);

  assign discard_done = discard && (outstanding == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active  <= 1'b0;
      discard <= 1'b0;
      blocked <= 1'b0;
      packing <= 1'b0;
      done    <= 1'b0;
    end else begin
      done <= (accept && empty_cmd) || (b_valid_i && b_last_i);

      if (accept && !empty_cmd) begin
        active  <= 1'b1;
        packing <= 1'b1;
      end else if (b_valid_i && b_last_i) begin
        active <= 1'b0;
      end

      if (take && row_end && (row == last_row)) begin
        packing <= 1'b0;
      end

      if (stop_i && active) begin
        discard <= 1'b1;
      end

      if (gen_fail) begin
        blocked <= 1'b1;
      end

      if (discard_done) begin
        active  <= 1'b0;
        discard <= 1'b0;
        blocked <= 1'b0;
        packing <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      last_col <= cmd.cmd.row_len - DimW'(1);
      last_row <= cmd.cmd.rows - DimW'(1);
      esize    <= cmd.cmd.esize;
      last_pos <= 4'hF & ~((4'd1 << cmd.cmd.esize) - 4'd1);
    end
  end

  assign busy_o = active || discard;

  // ---------------------------------------------------------------------------
  // Element buffer
  // ---------------------------------------------------------------------------
  // Elements arrive through a two-entry skid buffer, so that no input reaches
  // the element RAM and the ready is a flop. Whether the channel keeps an
  // element is decided on arrival and travels with it. An element is kept
  // from the cycle in which the channel takes its command, because elements
  // may follow the port handshake of the command at once. A producer holds
  // no more credits than the buffer has room, so the skid output never waits
  // and the ready stays high for every element that has a credit.
  assign elem_open = (active || (accept && !empty_cmd)) && !discard && !stop_i;
  assign elem_push = elem_arrived && elem_kept && !discard;
  assign elem_taken = !elem_kept || discard || (elem_space != '0);

  sgof_skid #(
      .Width(ElemW + 1)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .enable_i   (1'b1),
      .in_valid_i (in.valid),
      .in_ready_o (in.ready),
      .in_data_i  ({elem_open, in.data}),
      .out_valid_o(elem_arrived),
      .out_ready_i(elem_taken),
      .out_data_o ({elem_kept, elem_in})
  );

  sgof_dma_buf #(
      .Depth(WrCredits),
      .Width(ElemW)
  ) u_elements (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (discard),
      .reserve_i      (elem_push),
      .reserve_count_i(BeatsW'(1)),
      .space_o        (elem_space),
      .in_valid_i     (elem_push),
      .in_data_i      (elem_in),
      .out_valid_o    (elem_valid),
      .out_ready_i    (take),
      .out_data_o     (elem_data),
      .release_o      (elem_release),
      .empty_o        ()
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in.credit_ret <= 1'b0;
    end else begin
      in.credit_ret <= elem_release;
    end
  end

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (esize)
      Elem1: begin
        lane_mask  = AxiStrbW'(16'h0001) << pos;
        replicated = {16{elem_data[7:0]}};
      end
      Elem2: begin
        lane_mask  = AxiStrbW'(16'h0003) << pos;
        replicated = {8{elem_data[15:0]}};
      end
      Elem4: begin
        lane_mask  = AxiStrbW'(16'h000F) << pos;
        replicated = {4{elem_data[31:0]}};
      end
      default: begin
        lane_mask  = AxiStrbW'(16'h00FF) << pos;
        replicated = {2{elem_data}};
      end
    endcase
    for (int lane = 0; lane < AxiStrbW; lane++) begin
      bit_mask[8*lane+:8] = {8{lane_mask[lane]}};
    end
  end

  assign merged_data = (beat_data & ~bit_mask) | (replicated & bit_mask);
  assign merged_strb = beat_strb | lane_mask;
  assign row_end     = (col == last_col);
  // The packer runs on in the first stop cycle, so that the stop input reaches
  // no RAM pin. Discard holds it from the next cycle, and a beat packed then
  // is never claimed by a burst.
  assign take        = elem_valid && packing && !discard && (beat_space != '0);
  assign beat_write  = take && (row_end || (pos == last_pos));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || discard) begin
      col       <= '0;
      row       <= '0;
      pos       <= '0;
      beat_strb <= '0;
    end else if (take) begin
      col <= row_end ? '0 : col + DimW'(1);
      if (row_end) begin
        row <= (row == last_row) ? '0 : row + DimW'(1);
      end
      if (beat_write) begin
        pos       <= '0;
        beat_strb <= '0;
      end else begin
        pos       <= pos + (4'd1 << esize);
        beat_strb <= merged_strb;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      beat_data <= merged_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  sgof_dma_buf #(
      .Depth(BeatBufBeats),
      .Width(BeatW)
  ) u_beats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (discard_done),
      .reserve_i      (beat_write),
      .reserve_count_i(BeatsW'(1)),
      .space_o        (beat_space),
      .in_valid_i     (beat_write),
      .in_data_i      ({merged_strb, merged_data}),
      .out_valid_o    (w_valid_o),
      .out_ready_i    (w_ready_i),
      .out_data_o     (w_entry),
      .release_o      (),
      .empty_o        ()
  );

  assign w_data_o = w_entry[AxiDataW-1:0];
  assign w_strb_o = w_entry[BeatW-1:AxiDataW];

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  sgof_dma_burst u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (stop_i || discard),
      .start_i       (accept && !empty_cmd),
      .cmd_i         (cmd.cmd),
      .burst_valid_o (gen_valid),
      .burst_ready_i (gen_ready),
      .burst_addr_o  (gen_addr),
      .burst_beats_o (gen_beats),
      .burst_last_o  (gen_last),
      .burst_inside_o(gen_inside)
  );

  assign aw_valid_o = gen_valid && gen_inside && !blocked && !stop_i && !discard
      && (beats_ready >= BeatSpaceW'(gen_beats));
  assign aw_addr_o = gen_addr;
  assign aw_beats_o = gen_beats;
  assign aw_last_o = gen_last;
  assign gen_ready = aw_grant_i;
  assign gen_fail = gen_valid && !gen_inside && !blocked && !stop_i && !discard;

  // Beats packed but not yet claimed by a burst, and bursts awaiting B
  always_ff @(posedge clk_i) begin
    if (!rst_ni || discard_done) begin
      beats_ready <= '0;
    end else begin
      beats_ready <= beats_ready + BeatSpaceW'(beat_write) - (aw_grant_i ? BeatSpaceW'(gen_beats) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutW'(aw_grant_i) - OutW'(b_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_err_o <= 1'b0;
    end else begin
      win_err_o <= gen_fail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_fail) begin
      win_addr_o <= gen_addr;
    end
  end

endmodule
