// =============================================================================
// sgof_dma_rd.sv : 2-D read channel, buffer and unpacker
// =============================================================================

module sgof_dma_rd
  import sgof_pkg::*;
#(
    parameter  int unsigned BufBeats = 128,
    localparam int unsigned BeatsW   = $clog2(MaxBurst + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,

    sgof_dma_cmd_if.dma cmd,
    sgof_stream_if.src  out,

    // Burst request
    output logic              ar_valid_o,
    input  logic              ar_grant_i,
    output logic [ AddrW-1:0] ar_addr_o,
    output logic [BeatsW-1:0] ar_beats_o,

    // Read data of this ID
    input logic                r_valid_i,
    input logic [AxiDataW-1:0] r_data_i,
    input logic                r_last_i,
    input logic                r_err_i,

    // Errors
    output logic             win_err_o,
    output logic [AddrW-1:0] win_addr_o,
    output logic             bus_err_o,
    output logic [AddrW-1:0] bus_addr_o,

    output logic busy_o
);

  localparam int unsigned SpaceW = $clog2(BufBeats + 1);
  localparam int unsigned OutW = $clog2(MaxRdOut + 1);

  logic                      accept;
  logic                      empty_cmd;
  logic                      active;
  logic                      discard;
  logic                      discard_done;
  logic                      blocked;
  logic                      done;

  logic       [    OutW-1:0] outstanding;
  logic                      burst_err_seen;
  logic       [   AddrW-1:0] inflight_addr;

  logic                      gen_valid;
  logic                      gen_ready;
  logic       [   AddrW-1:0] gen_addr;
  logic       [  BeatsW-1:0] gen_beats;
  logic                      gen_inside;
  logic                      gen_fail;

  logic       [  SpaceW-1:0] space;
  logic                      beat_valid;
  logic                      beat_ready;
  logic       [AxiDataW-1:0] beat_data;

  // Unpacker
  logic       [    DimW-1:0] last_col;
  logic       [    DimW-1:0] last_row;
  logic       [         3:0] last_index;
  elem_size_e                esize;
  logic       [    DimW-1:0] col;
  logic       [    DimW-1:0] row;
  logic       [         3:0] index;
  logic                      take;
  logic                      row_end;
  logic                      beat_end;
  logic                      last_elem;
  logic                      draining;
  logic       [   ElemW-1:0] elem;
  logic                      skid_ready;
  logic                      skid_clear;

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
      done    <= 1'b0;
    end else begin
      done <= (accept && empty_cmd) || (draining && !out.valid && !discard);

      if (accept && !empty_cmd) begin
        active <= 1'b1;
      end else if (draining && !out.valid) begin
        active <= 1'b0;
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
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      last_col <= cmd.cmd.row_len - DimW'(1);
      last_row <= cmd.cmd.rows - DimW'(1);
      esize    <= cmd.cmd.esize;
      last_index <= 4'hF >> cmd.cmd.esize;
    end
  end

  assign busy_o = active || discard;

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
      .burst_last_o  (),
      .burst_inside_o(gen_inside)
  );

  assign ar_valid_o = gen_valid && gen_inside && !blocked && !stop_i && !discard
      && (space >= SpaceW'(gen_beats));
  assign ar_addr_o = gen_addr;
  assign ar_beats_o = gen_beats;
  assign gen_ready = ar_grant_i;
  assign gen_fail = gen_valid && !gen_inside && !blocked && !stop_i && !discard;

  // Outstanding bursts and their addresses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding    <= '0;
      burst_err_seen <= 1'b0;
    end else begin
      outstanding <= outstanding + OutW'(ar_grant_i) - OutW'(r_valid_i && r_last_i);
      if (r_valid_i) begin
        burst_err_seen <= (burst_err_seen || r_err_i) && !r_last_i;
      end
    end
  end

  // One entry more than the bursts a channel can have outstanding, because a
  // burst can be granted in the cycle in which the last beat of another
  // leaves
  sgof_fifo #(
      .Width(AddrW),
      .Depth(MaxRdOut + 1)
  ) u_inflight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (ar_grant_i),
      .in_ready_o (),
      .in_data_i  (gen_addr),
      .out_valid_o(),
      .out_ready_i(r_valid_i && r_last_i),
      .out_data_o (inflight_addr),
      .count_o    ()
  );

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

  // Bus errors leave unregistered, because the R beat is already registered
  assign bus_err_o  = r_valid_i && r_err_i && !burst_err_seen;
  assign bus_addr_o = inflight_addr;

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  sgof_dma_buf #(
      .Depth(BufBeats),
      .Width(AxiDataW)
  ) u_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (discard),
      .reserve_i      (ar_grant_i),
      .reserve_count_i(gen_beats),
      .space_o        (space),
      .in_valid_i     (r_valid_i),
      .in_data_i      (r_data_i),
      .out_valid_o    (beat_valid),
      .out_ready_i    (beat_ready),
      .out_data_o     (beat_data),
      .release_o      (),
      .empty_o        ()
  );

  // ---------------------------------------------------------------------------
  // Unpacker
  // ---------------------------------------------------------------------------
  assign take       = beat_valid && active && !discard && skid_ready;
  assign row_end    = (col == last_col);
  assign beat_end   = row_end || (index == last_index);
  assign beat_ready = take && beat_end;
  assign last_elem  = row_end && (row == last_row);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || discard) begin
      col      <= '0;
      row      <= '0;
      index    <= '0;
      draining <= 1'b0;
    end else begin
      if (take) begin
        index <= beat_end ? '0 : index + 4'd1;
        col   <= row_end ? '0 : col + DimW'(1);
        if (row_end) begin
          row <= (row == last_row) ? '0 : row + DimW'(1);
        end
      end

      // The command ends once its last element has left the output buffer
      if (take && last_elem) begin
        draining <= 1'b1;
      end else if (!out.valid) begin
        draining <= 1'b0;
      end
    end
  end

  always_comb begin
    unique case (esize)
      Elem1:   elem = ElemW'(beat_data[8*index+:8]);
      Elem2:   elem = ElemW'(beat_data[16*index[2:0]+:16]);
      Elem4:   elem = ElemW'(beat_data[32*index[1:0]+:32]);
      default: elem = beat_data[64*index[0]+:64];
    endcase
  end

  // Output buffer, cleared with the stop that sets discard
  assign skid_clear = (stop_i && active) || discard;

  sgof_skid #(
      .Width(ElemW + 2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (skid_clear),
      .enable_i   (1'b1),
      .in_valid_i (take),
      .in_ready_o (skid_ready),
      .in_data_i  ({last_elem, row_end, elem}),
      .out_valid_o(out.valid),
      .out_ready_i(out.ready),
      .out_data_o ({out.eof, out.eol, out.data})
  );

endmodule
