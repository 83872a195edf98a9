rtl/pkg/sgof_pkg.sv
rtl/if/sgof_pass_if.sv
rtl/if/sgof_stream_if.sv
rtl/if/sgof_fill_if.sv
rtl/if/sgof_warp_if.sv
rtl/common/sgof_fifo.sv
rtl/common/sgof_fifo_chk.sv
rtl/common/sgof_ram_sp.sv
rtl/common/sgof_ram_1r1w.sv
rtl/common/sgof_skid.sv
rtl/common/sgof_pass_reg.sv
-f rtl/warp.f
dv/unit/warp/tb_sgof_warp.sv
