rtl/sgm/agg/sgof_sgm_agg_pkg.sv
rtl/sgm/agg/sgof_sgm_agg_port.sv
rtl/sgm/agg/sgof_sgm_agg_lane.sv
rtl/sgm/agg/sgof_sgm_agg_left.sv
rtl/sgm/agg/sgof_sgm_agg_upper.sv
rtl/sgm/agg/sgof_sgm_agg.sv
rtl/sgm/agg/sgof_sgm_agg_port_chk.sv
rtl/sgm/agg/sgof_sgm_agg_chk.sv
rtl/sgm/agg/sgof_sgm_agg_power_chk.sv
rtl/sgm/agg/sgof_sgm_agg_upper_power_chk.sv
rtl/sgm/agg/sgof_sgm_agg_lane_power_chk.sv
