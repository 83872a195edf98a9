rtl/pkg/sgof_pkg.sv
rtl/if/sgof_dma_cmd_if.sv
rtl/if/sgof_dma_ctl_if.sv
rtl/if/sgof_stream_if.sv
rtl/if/sgof_wr_if.sv
rtl/common/sgof_fifo.sv
rtl/common/sgof_skid.sv
rtl/common/sgof_fifo_chk.sv
rtl/common/sgof_ram_1r1w.sv
-f rtl/sgm/dma.f
dv/unit/dma/sgof_dma_tb_pkg.sv
dv/unit/dma/sgof_dma_mem.sv
dv/sgm/unit/dma/sgof_sgm_dma_tb.sv
