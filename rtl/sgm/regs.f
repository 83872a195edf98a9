rtl/sgm/regs/sgof_sgm_regs.sv
rtl/sgm/regs/sgof_sgm_regs_chk.sv
