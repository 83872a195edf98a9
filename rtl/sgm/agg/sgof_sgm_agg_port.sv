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

    input  logic                   read_i,
    input  logic       [AddrW-1:0] read_addr_i,
    output path_word_t             rdata_o,      // the clock after read_i

    input logic                   push_i,
    input logic       [AddrW-1:0] push_addr_i,
    input path_word_t             push_data_i
);

  typedef struct packed {
    logic [AddrW-1:0] addr;
    path_word_t       data;
  } staged_t;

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
  // Storage
  // ---------------------------------------------------------------------------
  sgof_ram_sp #(
      .Depth(Depth),
      .Width($bits(path_word_t))
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (read_i || write),
      .we_i   (write),
      .addr_i (read_i ? read_addr_i : head.addr),
      .wdata_i(head.data),
      .rdata_o(rdata_o)
  );

endmodule
