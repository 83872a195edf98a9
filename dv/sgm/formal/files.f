rtl/pkg/sgof_pkg.sv
rtl/sgm/pkg/sgof_sgm_pkg.sv
rtl/if/sgof_wr_if.sv
rtl/sgm/if/sgof_sgm_ctl_if.sv
rtl/sgm/if/sgof_sgm_cost_if.sv
rtl/sgm/if/sgof_sgm_sum_if.sv
rtl/common/sgof_ram_sp.sv
rtl/common/sgof_ram_1r1w.sv
rtl/common/sgof_fifo.sv
rtl/common/sgof_skid.sv
rtl/common/sgof_fifo_chk.sv
-f rtl/sgm/agg.f
-f rtl/sgm/select.f
dv/sgm/formal/sgof_sgm_agg_ram_sva.sv
dv/sgm/formal/sgof_sgm_select_order_sva.sv
dv/sgm/formal/sgof_sgm_formal_tb.sv
