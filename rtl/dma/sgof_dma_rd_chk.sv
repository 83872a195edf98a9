// =============================================================================
// sgof_dma_rd_chk.sv : RAM enables of a DMA read channel
// =============================================================================

module sgof_dma_rd_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic active,
    input logic discard,
    input logic r_valid_i,
    input logic beat_ram_we,
    input logic beat_ram_re,
    input logic beat_ram_stored,
    input logic ar_grant_i,
    input logic inflight_ready
);

  // Burst addresses
  a_inflight_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_grant_i |-> inflight_ready)
  else $error("burst granted with its address queue full");

  // Beat RAM write enable
  a_beat_ram_we_no_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_ram_we |-> r_valid_i)
  else $error("beat RAM we high with no read beat valid");

  a_beat_ram_we_no_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_ram_we |-> active && !discard)
  else $error("beat RAM we high with no read command active");

  // Beat RAM read enable
  a_beat_ram_re_no_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_ram_re |-> beat_ram_stored)
  else $error("beat RAM re high with no beat stored");

  a_beat_ram_re_no_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_ram_re |-> active && !discard)
  else $error("beat RAM re high with no read command active");

endmodule

bind sgof_dma_rd sgof_dma_rd_chk u_sgof_dma_rd_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active         (active),
    .discard        (discard),
    .r_valid_i      (r_valid_i),
    .beat_ram_we    (u_buf.u_ram.we_i),
    .beat_ram_re    (u_buf.u_ram.re_i),
    .beat_ram_stored(u_buf.stored != '0),
    .ar_grant_i     (ar_grant_i),
    .inflight_ready (u_inflight.in_ready_o)
);
