rtl/warp/sgof_warp_pkg.sv
rtl/warp/sgof_warp_up.sv
rtl/warp/sgof_warp_pos.sv
rtl/warp/sgof_warp_tag.sv
rtl/warp/sgof_warp_fill.sv
rtl/warp/sgof_warp_data.sv
rtl/warp/sgof_warp.sv
rtl/warp/sgof_warp_chk.sv
