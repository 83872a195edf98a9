rtl/grad/sgof_recip_table.sv
rtl/grad/sgof_recip.sv
rtl/grad/sgof_grad_terms.sv
rtl/grad/sgof_grad.sv
rtl/grad/sgof_recip_chk.sv
rtl/grad/sgof_grad_chk.sv
