// =============================================================================
// sgof_sgm_dma_power_chk.sv : channel buffer RAM enable assertions
// =============================================================================

module sgof_sgm_dma_power_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       idle,
    input logic [1:0] r_route,
    input logic [1:0] read_we,
    input logic [1:0] read_re,
    input logic [1:0] read_stored,
    input logic [1:0] element_arrived,
    input logic [1:0] element_we,
    input logic [1:0] element_re,
    input logic [1:0] element_stored,
    input logic [1:0] beat_take,
    input logic [1:0] beat_we,
    input logic [1:0] beat_re,
    input logic [1:0] beat_stored
);

  // ---------------------------------------------------------------------------
  // Writes only for arriving data, reads only of held data
  // ---------------------------------------------------------------------------
  a_read_buffer_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_we & ~r_route) == '0)
  else $error("read buffer RAM written without an R beat of its channel");

  a_element_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (element_we & ~element_arrived) == '0)
  else $error("element RAM written without an arriving element");

  a_beat_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (beat_we & ~beat_take) == '0)
  else $error("beat RAM written without a packed element");

  a_buffer_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((read_re & ~read_stored) | (element_re & ~element_stored) | (beat_re & ~beat_stored)) == '0)
  else $error("buffer RAM read while it holds nothing");

  // ---------------------------------------------------------------------------
  // Idle between jobs
  // ---------------------------------------------------------------------------
  a_idle_rams :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle |-> ((read_we | read_re | element_we | element_re | beat_we | beat_re) == '0))
  else $error("DMA buffer RAM enabled while the DMA is idle");

endmodule

bind sgof_sgm_dma sgof_sgm_dma_power_chk u_sgof_sgm_dma_power_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .idle           (ctl.idle),
    .r_route        (r_route),
    .read_we        ({u_right.u_buf.u_ram.we_i, u_left.u_buf.u_ram.we_i}),
    .read_re        ({u_right.u_buf.u_ram.re_i, u_left.u_buf.u_ram.re_i}),
    .read_stored    ({u_right.u_buf.stored != '0, u_left.u_buf.stored != '0}),
    .element_arrived({u_odd.elem_arrived, u_even.elem_arrived}),
    .element_we     ({u_odd.u_elements.u_ram.we_i, u_even.u_elements.u_ram.we_i}),
    .element_re     ({u_odd.u_elements.u_ram.re_i, u_even.u_elements.u_ram.re_i}),
    .element_stored ({u_odd.u_elements.stored != '0, u_even.u_elements.stored != '0}),
    .beat_take      ({u_odd.take, u_even.take}),
    .beat_we        ({u_odd.u_beats.u_ram.we_i, u_even.u_beats.u_ram.we_i}),
    .beat_re        ({u_odd.u_beats.u_ram.re_i, u_even.u_beats.u_ram.re_i}),
    .beat_stored    ({u_odd.u_beats.stored != '0, u_even.u_beats.stored != '0})
);
