// =============================================================================
// sgof_sgm_select_right.sv : right disparity running minima
// =============================================================================

// Entry p of a row's minima belongs to right pixel x - p while left pixel x
// passes, so slot g always updates entries 16g to 16g+15 and the whole set
// moves up by one per pixel. The move is folded into the update: lane j takes
// the old entry j-1, and lane 0 takes the old entry 15 of the group before,
// kept from the previous slot. Entries with p > x hold leftovers of the row
// before and are never written out.
module sgof_sgm_select_right
  import sgof_pkg::*;
  import sgof_sgm_pkg::*;
#(
    parameter  int unsigned MAX_DISP  = SgmDefaultMaxDisp,
    parameter  int unsigned SeqW      = 9,
    localparam int unsigned RightW    = $clog2(2 * MAX_DISP),
    localparam int unsigned BankAddrW = RightW - LaneW
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic [DispW-1:0] ndisp_i,

    // Slot
    input logic                  valid_i,
    input logic                  row_b_i,
    input logic     [  DimW-1:0] x_i,
    input logic     [GroupW-1:0] group_i,
    input logic                  first_i,
    input logic                  last_i,
    input logic                  last_col_i,
    input logic     [  SeqW-1:0] seq_i,
    input sum_vec_t              sum_i,

    // Final right disparities, one bank per lane
    output logic                            row_b_o,
    output logic [Lanes-1:0]                bank_we_o,
    output logic [Lanes-1:0][BankAddrW-1:0] bank_addr_o,
    output logic [Lanes-1:0][ DispIdxW-1:0] bank_data_o,

    // Right pixels before final_seq_o are final, in row row_b_o
    output logic            final_valid_o,
    output logic [SeqW-1:0] final_seq_o
);

  localparam int unsigned MaxGroups = MAX_DISP / Lanes;
  localparam int unsigned GroupAddrW = $clog2(MaxGroups);
  localparam int unsigned MinAddrW = GroupAddrW + 1;
  localparam int unsigned ReachW = DimW + 1;

  typedef struct packed {
    logic [SumW-1:0]     sum;
    logic [DispIdxW-1:0] disp;
  } entry_t;

  typedef entry_t [Lanes-1:0] word_t;

  typedef struct packed {
    logic              row_b;
    logic [DimW-1:0]   x;
    logic [GroupW-1:0] group;
    logic              first;
    logic              last;
    logic              last_col;
  } tag_t;

  logic                                        read_en;
  logic        [  MinAddrW-1:0]                read_addr;
  word_t                                       old_word;
  word_t                                       new_word;
  entry_t                                      carry_q;

  logic                                        update_valid_q;
  tag_t                                        update_tag_q;
  logic        [      SeqW-1:0]                update_seq_q;
  sum_vec_t                                    update_sum_q;
  logic        [    RightW-1:0]                update_base;
  logic signed [    ReachW-1:0]                update_reach;
  logic        [      SeqW-1:0]                row_done_seq;
  logic        [      SeqW-1:0]                window_done_seq;

  logic                                        write_valid_q;
  word_t                                       write_word_q;
  logic                                        write_row_b_q;
  logic        [GroupAddrW-1:0]                write_group_q;
  logic                                        write_last_q;
  logic                                        write_last_col_q;
  logic        [    RightW-1:0]                write_base_q;
  logic signed [    ReachW-1:0]                write_reach_q;
  logic        [      SeqW-1:0]                write_final_q;

  logic        [     Lanes-1:0]                lane_out;
  logic        [     LaneW-1:0]                base_lane;
  logic        [ BankAddrW-1:0]                base_addr;
  logic        [ BankAddrW-1:0]                base_addr_below;

  logic        [     Lanes-1:0]                bank_we_q;
  logic        [     Lanes-1:0][BankAddrW-1:0] bank_addr_q;
  logic        [     Lanes-1:0][ DispIdxW-1:0] bank_data_q;
  logic                                        row_b_q;
  logic                                        final_valid_q;
  logic        [      SeqW-1:0]                final_seq_q;

  // ---------------------------------------------------------------------------
  // Minima RAM, one word per row and group
  // ---------------------------------------------------------------------------
  assign read_en   = valid_i;
  assign read_addr = {row_b_i, group_i[GroupAddrW-1:0]};

  sgof_ram_1r1w #(
      .Depth(2 * MaxGroups),
      .Width($bits(word_t))
  ) u_minima (
      .clk_i  (clk_i),
      .we_i   (write_valid_q),
      .waddr_i({write_row_b_q, write_group_q}),
      .wdata_i(write_word_q),
      .re_i   (read_en),
      .raddr_i(read_addr),
      .rdata_o(old_word)
  );

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      update_tag_q <= '{
          row_b: row_b_i,
          x: x_i,
          group: group_i,
          first: first_i,
          last: last_i,
          last_col: last_col_i
      };
      update_seq_q <= seq_i;
      update_sum_q <= sum_i;
    end
    if (update_valid_q) begin
      carry_q <= old_word[Lanes-1];
    end
  end

  // Strict less-than keeps the smaller disparity, which arrives first
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_update
    entry_t source;
    logic   fresh;

    if (lane == 0) begin : g_carry
      assign source = carry_q;
      assign fresh  = update_tag_q.first;
    end else begin : g_shift
      assign source = old_word[lane-1];
      assign fresh  = 1'b0;
    end

    always_comb begin
      if (fresh || (update_sum_q[lane] < source.sum)) begin
        new_word[lane].sum  = update_sum_q[lane];
        new_word[lane].disp = {update_tag_q.group, LaneW'(lane)};
      end else begin
        new_word[lane] = source;
      end
    end
  end

  // Right pixel of lane 0, and the lanes whose right pixel lies inside the row
  assign update_base  = update_seq_q[RightW-1:0] - (RightW'(update_tag_q.group) << LaneW);
  assign update_reach = signed'({1'b0, update_tag_q.x}) - signed'(ReachW'(update_tag_q.group) << LaneW);

  // Right pixel x-NDISP+1 is final after every pixel, the whole row at its end
  assign row_done_seq    = update_seq_q + SeqW'(1);
  assign window_done_seq = SeqW'(32'(update_seq_q) + 32'd2 - 32'(ndisp_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= update_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_q) begin
      write_word_q     <= new_word;
      write_row_b_q    <= update_tag_q.row_b;
      write_group_q    <= update_tag_q.group[GroupAddrW-1:0];
      write_last_q     <= update_tag_q.last;
      write_last_col_q <= update_tag_q.last_col;
      write_base_q     <= update_base;
      write_reach_q    <= update_reach;
      write_final_q    <= update_tag_q.last_col ? row_done_seq : window_done_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Final entries to the banks
  // ---------------------------------------------------------------------------
  // Entry 16g+j is final at the last pixel of a row, and entry NDISP-1 at
  // every pixel. Only entries of right pixels inside the row are written.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_out[lane] = write_valid_q && (write_last_col_q || (write_last_q && lane == Lanes - 1)) &&
          (write_reach_q >= signed'(ReachW'(lane)));
    end
  end

  // Lane j writes right pixel base - j, which sits in bank (base - j) mod 16
  assign base_lane       = write_base_q[LaneW-1:0];
  assign base_addr       = write_base_q[RightW-1:LaneW];
  assign base_addr_below = base_addr - BankAddrW'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      bank_we_q     <= '0;
      final_valid_q <= 1'b0;
    end else begin
      for (int unsigned bank = 0; bank < Lanes; bank++) begin
        bank_we_q[bank] <= lane_out[base_lane-LaneW'(bank)];
      end
      final_valid_q <= write_valid_q && write_last_q && (write_last_col_q ||
          (write_reach_q >= signed'(ReachW'(Lanes - 1))));
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      for (int unsigned bank = 0; bank < Lanes; bank++) begin
        bank_addr_q[bank] <= (LaneW'(bank) <= base_lane) ? base_addr : base_addr_below;
        bank_data_q[bank] <= write_word_q[base_lane-LaneW'(bank)].disp;
      end
      row_b_q     <= write_row_b_q;
      final_seq_q <= write_final_q;
    end
  end

  assign row_b_o       = row_b_q;
  assign bank_we_o     = bank_we_q;
  assign bank_addr_o   = bank_addr_q;
  assign bank_data_o   = bank_data_q;
  assign final_valid_o = final_valid_q;
  assign final_seq_o   = final_seq_q;

endmodule
