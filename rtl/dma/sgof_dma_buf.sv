// =============================================================================
// sgof_dma_buf.sv : reserved RAM buffer with prefetch FIFO
// =============================================================================

// Space is taken by reserve_i (ahead of the writes) and given back when an
// entry is read out of the RAM into the three-entry prefetch FIFO, so the
// FIFO never refuses a read.
module sgof_dma_buf
  import sgof_pkg::*;
#(
    parameter  int unsigned Depth  = 128,
    parameter  int unsigned Width  = 128,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned BeatsW = $clog2(MaxBurst + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              reserve_i,
    input  logic [BeatsW-1:0] reserve_count_i,
    output logic [CountW-1:0] space_o,
    input  logic              in_valid_i,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic              release_o,
    output logic              empty_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned PrefetchDepth = 3;

  logic [  PtrW-1:0] wr_ptr;
  logic [  PtrW-1:0] rd_ptr;
  logic [CountW-1:0] stored;
  logic [CountW-1:0] space;
  logic              ram_write;
  logic              ram_read;
  logic              read_pending;
  logic [ Width-1:0] ram_rdata;
  logic [       1:0] prefetch_count;

  if (Depth != (1 << PtrW)) begin : g_depth_check
    $error("sgof_dma_buf: Depth must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Pointers and occupancy
  // ---------------------------------------------------------------------------
  assign ram_write = in_valid_i && !clear_i;
  assign ram_read  = (stored != '0) && !clear_i
      && ((3'(prefetch_count) + 3'(read_pending)) < 3'(PrefetchDepth));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      stored       <= '0;
      space        <= CountW'(Depth);
      read_pending <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr <= wr_ptr + PtrW'(1);
      end
      if (ram_read) begin
        rd_ptr <= rd_ptr + PtrW'(1);
      end
      stored       <= stored + CountW'(ram_write) - CountW'(ram_read);
      space        <= space - (reserve_i ? CountW'(reserve_count_i) : '0) + CountW'(ram_read);
      read_pending <= ram_read;
    end
  end

  assign space_o   = space;
  assign release_o = ram_read;
  assign empty_o   = (stored == '0) && !read_pending && (prefetch_count == '0);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  sgof_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(wr_ptr),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Prefetch
  // ---------------------------------------------------------------------------
  sgof_fifo #(
      .Width(Width),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (read_pending),
      .in_ready_o (),
      .in_data_i  (ram_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (prefetch_count)
  );

endmodule
