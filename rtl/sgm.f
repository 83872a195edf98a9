rtl/pkg/sgof_pkg.sv
rtl/sgm/pkg/sgof_sgm_pkg.sv
rtl/if/sgof_stream_if.sv
rtl/if/sgof_wr_if.sv
rtl/if/sgof_dma_cmd_if.sv
rtl/if/sgof_dma_ctl_if.sv
rtl/sgm/if/sgof_sgm_job_if.sv
rtl/sgm/if/sgof_sgm_ctl_if.sv
rtl/sgm/if/sgof_sgm_census_if.sv
rtl/sgm/if/sgof_sgm_cost_if.sv
rtl/sgm/if/sgof_sgm_sum_if.sv
rtl/common/sgof_ram_sp.sv
rtl/common/sgof_ram_1r1w.sv
rtl/common/sgof_fifo.sv
rtl/common/sgof_skid.sv
rtl/common/sgof_fifo_chk.sv
-f rtl/sgm/regs.f
-f rtl/sgm/seq.f
-f rtl/sgm/dma.f
-f rtl/sgm/census.f
-f rtl/sgm/cost.f
-f rtl/sgm/agg.f
-f rtl/sgm/select.f
rtl/sgm/top/sgof_sgm_top.sv
