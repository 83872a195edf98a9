rtl/pkg/sgof_pkg.sv
rtl/if/sgof_job_if.sv
rtl/if/sgof_pass_if.sv
rtl/if/sgof_dma_ctl_if.sv
rtl/if/sgof_dma_cmd_if.sv
rtl/common/sgof_fifo.sv
rtl/common/sgof_fifo_chk.sv
-f rtl/regs.f
-f rtl/seq.f
dv/unit/ctrl/sgof_ctrl_dma_model.sv
dv/unit/ctrl/sgof_ctrl_tb.sv
