-f rtl/sgof.f
dv/tb/sgof_tb.vlt
dv/tb/sgof_apb_bfm.sv
dv/tb/sgof_axi_mem.sv
dv/tb/sgof_tb.sv
dv/tb/sgof_apb_b2b_tb.sv
dv/tb/sgof_apb_bfm_tb.sv
