rtl/sgm/cost/sgof_sgm_cost.sv
rtl/sgm/cost/sgof_sgm_cost_chk.sv
rtl/sgm/cost/sgof_sgm_cost_power_chk.sv
