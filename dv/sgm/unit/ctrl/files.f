rtl/pkg/sgof_pkg.sv
rtl/sgm/pkg/sgof_sgm_pkg.sv
rtl/if/sgof_dma_cmd_if.sv
rtl/if/sgof_dma_ctl_if.sv
rtl/sgm/if/sgof_sgm_job_if.sv
rtl/sgm/if/sgof_sgm_ctl_if.sv
rtl/common/sgof_fifo.sv
rtl/common/sgof_fifo_chk.sv
-f rtl/sgm/regs.f
-f rtl/sgm/seq.f
dv/tb/sgof_tb.vlt
dv/tb/sgof_apb_bfm.sv
dv/sgm/unit/ctrl/sgof_sgm_ctrl_dma_model.sv
dv/sgm/unit/ctrl/sgof_sgm_ctrl_tb.sv
