rtl/sgm/select/sgof_sgm_select_min.sv
rtl/sgm/select/sgof_sgm_select_div.sv
rtl/sgm/select/sgof_sgm_select_right.sv
rtl/sgm/select/sgof_sgm_select_row.sv
rtl/sgm/select/sgof_sgm_select.sv
rtl/sgm/select/sgof_sgm_select_chk.sv
rtl/sgm/select/sgof_sgm_select_power_chk.sv
rtl/sgm/select/sgof_sgm_select_min_power_chk.sv
rtl/sgm/select/sgof_sgm_select_div_power_chk.sv
rtl/sgm/select/sgof_sgm_select_right_power_chk.sv
rtl/sgm/select/sgof_sgm_select_row_power_chk.sv
