// =============================================================================
// sgof_sgm_agg_port.sv : single-port word RAM with write staging
// =============================================================================

module sgof_sgm_agg_port
  import sgof_sgm_agg_pkg::*;
#(
    parameter  int unsigned Depth      = 256,
    parameter  int unsigned StageDepth = 15,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                   read_i,       // RAM read in the next clock
    input  logic       [AddrW-1:0] read_addr_i,
    output path_word_t             rdata_o,      // two clocks after read_i

    input logic                   push_i,
    input logic       [AddrW-1:0] push_addr_i,
    input path_word_t             push_data_i
);

  localparam int unsigned WordW = $bits(path_word_t);
  localparam int unsigned Slices = WordW / SliceW;
  localparam int unsigned Parts = (Depth + PartWords - 1) / PartWords;
  localparam int unsigned LocalW = (Parts > 1) ? $clog2(PartWords) : AddrW;
  localparam int unsigned PartW = (Parts > 1) ? $clog2(Parts) : 1;

  if (WordW % SliceW != 0) begin : g_slice_check
    $error("sgof_sgm_agg_port: SliceW must divide the path word");
  end

  typedef struct packed {
    logic [AddrW-1:0] addr;
    path_word_t       data;
  } staged_t;

  function automatic logic [PartW-1:0] part_of(input logic [AddrW-1:0] addr);
    return PartW'(32'(addr) >> LocalW);
  endfunction

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------
  // A staged word waits for a clock without a read, so reads keep their fixed
  // timing. The owner of the port keeps the staging delay shorter than the
  // time before the word is read.
  staged_t push_entry;
  staged_t head;
  logic    pending;
  logic    write;

  assign push_entry = '{addr: push_addr_i, data: push_data_i};
  assign write      = pending && !read_i;

  sgof_fifo #(
      .Width($bits(staged_t)),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push_i),
      .in_ready_o (),
      .in_data_i  (push_entry),
      .out_valid_o(pending),
      .out_ready_i(!read_i),
      .out_data_o (head),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------
  // Access registers of each part
  // ---------------------------------------------------------------------------
  // The access is registered a clock after the request, because a path RAM of
  // the widest builds is tiled from over a hundred macros. Each part keeps its
  // own registers, loaded only when the part is accessed, so that no register
  // drives more than one part and synthesis cannot merge the copies.
  logic       [AddrW-1:0]             access_addr;
  logic       [Parts-1:0]             part_read;
  logic       [Parts-1:0]             part_write;
  logic       [Parts-1:0]             part_en_q;
  logic       [Parts-1:0]             part_we_q;
  logic       [Parts-1:0][LocalW-1:0] part_addr_q;
  path_word_t [Parts-1:0]             part_wdata_q;

  assign access_addr = read_i ? read_addr_i : head.addr;

  always_comb begin
    for (int unsigned part = 0; part < Parts; part++) begin
      part_read[part]  = read_i && part_of(access_addr) == PartW'(part);
      part_write[part] = write && part_of(access_addr) == PartW'(part);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      part_en_q <= '0;
      part_we_q <= '0;
    end else begin
      part_en_q <= part_read | part_write;
      part_we_q <= part_write;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Parts; part++) begin
      if (part_read[part] || part_write[part]) begin
        part_addr_q[part] <= LocalW'(access_addr);
      end
      if (part_write[part]) begin
        part_wdata_q[part] <= head.data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  path_word_t [Parts-1:0] part_rdata;

  for (genvar part = 0; part < Parts; part++) begin : g_part
    localparam int unsigned PartDepth = (part < Parts - 1) ? PartWords : Depth - PartWords * (Parts - 1);
    localparam int unsigned PartAddrW = (PartDepth > 1) ? $clog2(PartDepth) : 1;

    logic [Slices-1:0][SliceW-1:0] slice_wdata;
    logic [Slices-1:0][SliceW-1:0] slice_rdata;

    assign slice_wdata = part_wdata_q[part];
    assign part_rdata[part] = slice_rdata;

    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      sgof_ram_sp #(
          .Depth(PartDepth),
          .Width(SliceW)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (part_en_q[part]),
          .we_i   (part_we_q[part]),
          .addr_i (PartAddrW'(part_addr_q[part])),
          .wdata_i(slice_wdata[slice]),
          .rdata_o(slice_rdata[slice])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // The parts hold their last read word, so the part select only moves on a read
  logic             read_q;
  logic [PartW-1:0] read_part_q;
  logic [PartW-1:0] data_part_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_part_q <= part_of(read_addr_i);
    end
    if (read_q) begin
      data_part_q <= read_part_q;
    end
  end

  assign rdata_o = part_rdata[data_part_q];

endmodule
