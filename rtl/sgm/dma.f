rtl/dma/sgof_dma_arb.sv
rtl/dma/sgof_dma_buf.sv
rtl/dma/sgof_dma_burst.sv
rtl/dma/sgof_dma_cmd_reg.sv
rtl/dma/sgof_dma_rd.sv
rtl/dma/sgof_dma_err.sv
rtl/dma/sgof_dma_wr.sv
rtl/sgm/dma/sgof_sgm_dma.sv
rtl/dma/sgof_dma_arb_chk.sv
rtl/dma/sgof_dma_cmd_reg_chk.sv
rtl/dma/sgof_dma_rd_chk.sv
rtl/dma/sgof_dma_wr_chk.sv
rtl/sgm/dma/sgof_sgm_dma_chk.sv
rtl/sgm/dma/sgof_sgm_dma_power_chk.sv
