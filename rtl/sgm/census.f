rtl/sgm/census/sgof_sgm_census_lines.sv
rtl/sgm/census/sgof_sgm_census_window.sv
rtl/sgm/census/sgof_sgm_census_head.sv
rtl/sgm/census/sgof_sgm_census.sv
rtl/sgm/census/sgof_sgm_census_lines_chk.sv
rtl/sgm/census/sgof_sgm_census_chk.sv
rtl/sgm/census/sgof_sgm_census_power_chk.sv
