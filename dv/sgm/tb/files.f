-f rtl/sgm.f
dv/sgm/tb/sgof_sgm_tb.vlt
dv/tb/sgof_apb_bfm.sv
dv/tb/sgof_axi_mem.sv
dv/sgm/tb/sgof_sgm_tb.sv
