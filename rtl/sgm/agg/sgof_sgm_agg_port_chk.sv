// =============================================================================
// sgof_sgm_agg_port_chk.sv : staging and single-port RAM assertions
// =============================================================================

module sgof_sgm_agg_port_chk #(
    parameter int unsigned Depth      = 256,
    parameter int unsigned StageDepth = 15,
    parameter int unsigned AddrW      = 8,
    parameter int unsigned EntryW     = 144,
    parameter int unsigned PtrW       = 4,
    parameter int unsigned CountW     = 4,
    parameter int unsigned Parts      = 1,
    parameter int unsigned LocalW     = 8
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          clear_i,
    input logic                          read_i,
    input logic [ AddrW-1:0]             read_addr_i,
    input logic                          push_i,
    input logic [ AddrW-1:0]             push_addr_i,
    input logic                          stage_ready,
    input logic [CountW-1:0]             stage_count,
    input logic [  PtrW-1:0]             stage_head,
    input logic [EntryW-1:0]             stage_mem  [StageDepth],
    input logic [ Parts-1:0]             part_en,
    input logic [ Parts-1:0]             part_we,
    input logic [ Parts-1:0][LocalW-1:0] part_addr
);

  // A staged word whose address is read now
  logic read_staged;

  always_comb begin
    read_staged = 1'b0;
    for (int entry = 0; entry < StageDepth; entry++) begin
      if (entry < int'(stage_count)) begin
        if (stage_mem[(int'(stage_head)+entry)%StageDepth][EntryW-1-:AddrW] == read_addr_i) begin
          read_staged = 1'b1;
        end
      end
    end
  end

  // Single port, with the access registered a clock after the request
  int unsigned             read_part_q;
  logic        [AddrW-1:0] read_addr_q;

  always_ff @(posedge clk_i) begin
    read_part_q <= 32'(read_addr_i) >> LocalW;
    read_addr_q <= read_addr_i;
  end

  a_one_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(part_en))
  else $error("two RAM parts enabled in one clock");

  a_read_write_one_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |=> part_we == '0)
  else $error("RAM written in a clock with a read");

  a_read_reaches_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i |=> part_en == Parts'(1) << read_part_q && part_addr[read_part_q] == LocalW'(read_addr_q))
  else $error("read request does not reach the RAM");

  // Addresses
  a_read_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> 32'(read_addr_i) < Depth)
  else $error("read address %0d past the RAM depth", read_addr_i);

  a_push_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> 32'(push_addr_i) < Depth)
  else $error("staged address %0d past the RAM depth", push_addr_i);

  // Staging
  a_stage_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) push_i |-> stage_ready)
  else $error("staging buffer full on a push");

  a_read_staged_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) read_i |-> !read_staged)
  else $error("read of address %0h while its word is still staged", read_addr_i);

  // Enables only for a read or a staged word out of reset
  a_enable_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_en != '0 |-> $past(
      rst_ni && (read_i || stage_count != '0)
  ))
  else $error("RAM enabled with no read and no staged word");

endmodule

bind sgof_sgm_agg_port sgof_sgm_agg_port_chk #(
    .Depth     (Depth),
    .StageDepth(StageDepth),
    .AddrW     (AddrW),
    .EntryW    ($bits(staged_t)),
    .PtrW      ((StageDepth > 1) ? $clog2(StageDepth) : 1),
    .CountW    ($clog2(StageDepth + 1)),
    .Parts     (Parts),
    .LocalW    (LocalW)
) u_sgof_sgm_agg_port_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .read_i     (read_i),
    .read_addr_i(read_addr_i),
    .push_i     (push_i),
    .push_addr_i(push_addr_i),
    .stage_ready(u_stage.in_ready_o),
    .stage_count(u_stage.count_o),
    .stage_head (u_stage.rd_ptr),
    .stage_mem  (u_stage.mem),
    .part_en    (part_en_q),
    .part_we    (part_we_q),
    .part_addr  (part_addr_q)
);
