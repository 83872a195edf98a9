# =============================================================================
# sgof_iter.sby : sgof_iter proofs, NUM_STAGES 2, 16 x 3 frame
# =============================================================================

[tasks]
order_prove  order prove
window_prove window prove
order_cover  order cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 144

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
order:  read_slang --top sgof_iter_formal_top -G MAX_WIDTH=16 -G NUM_STAGES=2 -G RECORD_TAGS=1 -G FLOW_TAGS=0 sgof_pkg.sv sgof_pass_if.sv sgof_beat_if.sv sgof_stream_if.sv sgof_wr_if.sv sgof_ram_sp.sv sgof_skid.sv sgof_stream_skid.sv sgof_pass_reg.sv sgof_beat_window.sv sgof_iter_delay.sv sgof_iter_stage.sv sgof_iter_head.sv sgof_iter.sv sgof_iter_stage_inv.sv sgof_iter_formal_top.sv sgof_iter_order_prop.sv
window: read_slang --top sgof_iter_formal_top -G MAX_WIDTH=16 -G NUM_STAGES=2 -G RECORD_TAGS=0 -G FLOW_TAGS=1 sgof_pkg.sv sgof_pass_if.sv sgof_beat_if.sv sgof_stream_if.sv sgof_wr_if.sv sgof_ram_sp.sv sgof_skid.sv sgof_stream_skid.sv sgof_pass_reg.sv sgof_beat_window.sv sgof_iter_delay.sv sgof_iter_stage.sv sgof_iter_head.sv sgof_iter.sv sgof_iter_stage_inv.sv sgof_iter_formal_top.sv sgof_iter_window_prop.sv
hierarchy -top sgof_iter_formal_top
proc

# Flow arithmetic replaced by free values
cutpoint w:*u_stage.next_flow
prep -top sgof_iter_formal_top

# RAM words as registers, which the induction solver handles far faster
memory_map -formal
opt -fast

[files]
../../rtl/pkg/sgof_pkg.sv
../../rtl/if/sgof_pass_if.sv
../../rtl/if/sgof_beat_if.sv
../../rtl/if/sgof_stream_if.sv
../../rtl/if/sgof_wr_if.sv
../../rtl/common/sgof_ram_sp.sv
../../rtl/common/sgof_skid.sv
../../rtl/common/sgof_stream_skid.sv
../../rtl/common/sgof_pass_reg.sv
../../rtl/common/sgof_beat_window.sv
../../rtl/iter/sgof_iter_delay.sv
../../rtl/iter/sgof_iter_stage.sv
../../rtl/iter/sgof_iter_head.sv
../../rtl/iter/sgof_iter.sv
sgof_iter_stage_inv.sv
sgof_iter_formal_top.sv
sgof_iter_order_prop.sv
sgof_iter_window_prop.sv
