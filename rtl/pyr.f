rtl/pyr/sgof_pyr_stage.sv
rtl/pyr/sgof_pyr.sv
rtl/pyr/sgof_pyr_stage_chk.sv
rtl/pyr/sgof_pyr_chk.sv
