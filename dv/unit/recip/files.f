rtl/pkg/sgof_pkg.sv
rtl/grad/sgof_recip_table.sv
rtl/grad/sgof_recip.sv
rtl/grad/sgof_recip_chk.sv
dv/unit/recip/sgof_recip_ref_pkg.sv
dv/unit/recip/tb_sgof_recip.sv
