rtl/pkg/sgof_pkg.sv
rtl/if/sgof_pass_if.sv
rtl/if/sgof_beat_if.sv
rtl/if/sgof_stream_if.sv
rtl/if/sgof_wr_if.sv
rtl/if/sgof_fill_if.sv
rtl/if/sgof_warp_if.sv
rtl/common/sgof_fifo.sv
rtl/common/sgof_fifo_chk.sv
rtl/common/sgof_ram_sp.sv
rtl/common/sgof_skid.sv
rtl/common/sgof_stream_skid.sv
rtl/common/sgof_pass_reg.sv
rtl/common/sgof_ram_1r1w.sv
rtl/common/sgof_skid.sv
rtl/common/sgof_pass_reg.sv
rtl/common/sgof_beat_window.sv
-f rtl/iter.f
-f rtl/warp.f
dv/formal/sgof_iter_order_sva.sv
dv/formal/sgof_iter_window_sva.sv
dv/formal/tb_iter_props.sv
dv/formal/sgof_warp_cache_sva.sv
dv/unit/warp/tb_sgof_warp.sv
