rtl/regs/sgof_regs.sv
rtl/regs/sgof_regs_chk.sv
