// =============================================================================
// sgof_dma_burst.sv : 2-D burst walker with window check
// =============================================================================

// The walker issues at most one burst every two cycles. The length is
// registered ahead of the address add, so each stage holds one 32-bit add or
// compare.
module sgof_dma_burst
  import sgof_pkg::*;
#(
    localparam int unsigned BeatsW = $clog2(MaxBurst + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  start_i,
    input  dma_cmd_t              cmd_i,
    output logic                  burst_valid_o,
    input  logic                  burst_ready_i,
    output logic     [ AddrW-1:0] burst_addr_o,
    output logic     [BeatsW-1:0] burst_beats_o,
    output logic                  burst_last_o,
    output logic                  burst_inside_o
);

  localparam int unsigned RowBytesW = DimW + 4;

  typedef enum logic [1:0] {
    GenIdle  = 2'd0,
    GenSetup = 2'd1,
    GenSize  = 2'd2,
    GenEmit  = 2'd3
  } gen_state_e;

  gen_state_e                 state;

  // Command
  logic       [    AddrW-1:0] stride;
  logic       [     DimW-1:0] row_len;
  elem_size_e                 esize;
  logic       [    AddrW-1:0] win_lo;
  logic       [      AddrW:0] win_hi;

  // Walk
  logic       [    AddrW-1:0] addr;
  logic       [    AddrW-1:0] next_row;
  logic       [     DimW-1:0] rows_left;
  logic       [     DimW-1:0] row_beats;
  logic       [     DimW-1:0] beats_left;
  logic       [   BeatsW-1:0] beats;
  logic       [RowBytesW-1:0] row_bytes;
  logic       [   BeatsW-1:0] to_boundary;
  logic       [   BeatsW-1:0] to_row_end;
  logic                       row_end;

  // Issue stage and check stage
  logic                       s1_valid;
  logic       [    AddrW-1:0] s1_addr;
  logic       [      AddrW:0] s1_end;
  logic       [   BeatsW-1:0] s1_beats;
  logic                       s1_last;
  logic                       s1_free;
  logic                       s2_valid;
  logic       [    AddrW-1:0] s2_addr;
  logic       [   BeatsW-1:0] s2_beats;
  logic                       s2_last;
  logic                       s2_inside;
  logic                       s2_load;

  // ---------------------------------------------------------------------------
  // Row and burst sizes
  // ---------------------------------------------------------------------------
  assign row_bytes   = RowBytesW'(row_len) << esize;

  // Beats to the next 4 KB boundary matter only in its last 256 bytes
  assign to_boundary = (addr[11:8] == 4'hF) ? BeatsW'(5'd16 - 5'(addr[7:4])) : BeatsW'(MaxBurst);
  assign to_row_end  = (beats_left < DimW'(MaxBurst)) ? BeatsW'(beats_left) : BeatsW'(MaxBurst);
  assign row_end     = (DimW'(beats) == beats_left);

  assign s2_load     = s1_valid && (!s2_valid || burst_ready_i);
  assign s1_free     = !s1_valid || s2_load;

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state    <= GenIdle;
      s1_valid <= 1'b0;
    end else begin
      if (s2_load) begin
        s1_valid <= 1'b0;
      end

      unique case (state)
        GenIdle: begin
          if (start_i) begin
            state <= GenSetup;
          end
        end

        GenSetup: begin
          state <= (rows_left == '0 || row_len == '0) ? GenIdle : GenSize;
        end

        GenSize: begin
          state <= GenEmit;
        end

        GenEmit: begin
          if (s1_free) begin
            s1_valid <= 1'b1;
            if (row_end && rows_left == DimW'(1)) begin
              state <= GenIdle;
            end else begin
              state <= GenSize;
            end
          end
        end

        default: state <= GenIdle;
      endcase
    end
  end

  // Row and beat counters
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rows_left  <= '0;
      beats_left <= '0;
    end else if (state == GenIdle && start_i) begin
      rows_left <= cmd_i.rows;
    end else if (state == GenSetup) begin
      beats_left <= DimW'((row_bytes + RowBytesW'(BeatBytes - 1)) >> 4);
    end else if (state == GenEmit && s1_free) begin
      if (row_end) begin
        rows_left  <= rows_left - DimW'(1);
        beats_left <= row_beats;
      end else begin
        beats_left <= beats_left - DimW'(beats);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state)
      GenIdle: begin
        if (start_i) begin
          addr    <= cmd_i.base;
          stride  <= cmd_i.stride;
          row_len <= cmd_i.row_len;
          esize   <= cmd_i.esize;
          win_lo  <= cmd_i.win_lo;
          win_hi  <= cmd_i.win_hi;
        end
      end

      GenSetup: begin
        row_beats <= DimW'((row_bytes + RowBytesW'(BeatBytes - 1)) >> 4);
        next_row  <= addr + stride;
      end

      GenSize: begin
        beats <= (to_boundary < to_row_end) ? to_boundary : to_row_end;
      end

      GenEmit: begin
        if (s1_free) begin
          s1_addr  <= addr;
          s1_end   <= {1'b0, addr} + (AddrW + 1)'({beats, 4'b0000});
          s1_beats <= beats;
          s1_last  <= row_end && (rows_left == DimW'(1));
          if (row_end) begin
            addr     <= next_row;
            next_row <= next_row + stride;
          end else begin
            addr <= addr + AddrW'({beats, 4'b0000});
          end
        end
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Window check
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      s2_valid <= 1'b0;
    end else if (s2_load) begin
      s2_valid <= 1'b1;
    end else if (burst_ready_i) begin
      s2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_addr   <= s1_addr;
      s2_beats  <= s1_beats;
      s2_last   <= s1_last;
      s2_inside <= (s1_addr >= win_lo) && (s1_end <= win_hi);
    end
  end

  assign burst_valid_o  = s2_valid;
  assign burst_addr_o   = s2_addr;
  assign burst_beats_o  = s2_beats;
  assign burst_last_o   = s2_last;
  assign burst_inside_o = s2_inside;

endmodule
