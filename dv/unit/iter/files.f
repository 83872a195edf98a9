rtl/pkg/sgof_pkg.sv
rtl/if/sgof_pass_if.sv
rtl/if/sgof_beat_if.sv
rtl/if/sgof_stream_if.sv
rtl/if/sgof_wr_if.sv
rtl/common/sgof_ram_sp.sv
rtl/common/sgof_skid.sv
rtl/common/sgof_stream_skid.sv
rtl/common/sgof_pass_reg.sv
-f rtl/iter.f
rtl/common/sgof_beat_window.sv
dv/unit/iter/tb_iter_ref_pkg.sv
dv/unit/iter/tb_iter_stage.sv
dv/unit/iter/tb_iter.sv
