rtl/sgm/seq/sgof_sgm_seq.sv
rtl/sgm/seq/sgof_sgm_seq_chk.sv
rtl/sgm/seq/sgof_sgm_seq_power_chk.sv
