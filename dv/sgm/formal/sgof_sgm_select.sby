# =============================================================================
# sgof_sgm_select.sby : word order proof of the select unit
# =============================================================================

[tasks]
sgm_order_prove  order prove
sgm_select_cover dense cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 230

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang --top sgof_sgm_select_formal_top sgof_pkg.sv sgof_sgm_pkg.sv sgof_stream_if.sv sgof_wr_if.sv sgof_sgm_ctl_if.sv sgof_sgm_sum_if.sv sgof_ram_1r1w.sv sgof_sgm_select_min.sv sgof_sgm_select_div.sv sgof_sgm_select_right.sv sgof_sgm_select_row.sv sgof_sgm_select.sv sgof_sgm_formal_head.sv sgof_sgm_select_order_prop.sv sgof_sgm_select_formal_top.sv
dense: read_slang --top sgof_sgm_select_formal_top -G DENSE=1 -G JOB_END=0 sgof_pkg.sv sgof_sgm_pkg.sv sgof_stream_if.sv sgof_wr_if.sv sgof_sgm_ctl_if.sv sgof_sgm_sum_if.sv sgof_ram_1r1w.sv sgof_sgm_select_min.sv sgof_sgm_select_div.sv sgof_sgm_select_right.sv sgof_sgm_select_row.sv sgof_sgm_select.sv sgof_sgm_formal_head.sv sgof_sgm_select_order_prop.sv sgof_sgm_select_formal_top.sv
hierarchy -top sgof_sgm_select_formal_top
proc

# Sums and disparities are free, only the order of the words is checked
cutpoint w:*u_left.rdata_o w:*u_right.rdata_o w:*u_minima.rdata_o
prep -top sgof_sgm_select_formal_top
memory_map -formal
opt -fast

# Drop the unused word bits of the staging FIFOs
splitcells
opt_clean -purge
stat

[files]
../../../rtl/pkg/sgof_pkg.sv
../../../rtl/sgm/pkg/sgof_sgm_pkg.sv
../../../rtl/if/sgof_stream_if.sv
../../../rtl/if/sgof_wr_if.sv
../../../rtl/sgm/if/sgof_sgm_ctl_if.sv
../../../rtl/sgm/if/sgof_sgm_sum_if.sv
../../../rtl/common/sgof_ram_1r1w.sv
../../../rtl/sgm/select/sgof_sgm_select_min.sv
../../../rtl/sgm/select/sgof_sgm_select_div.sv
../../../rtl/sgm/select/sgof_sgm_select_right.sv
../../../rtl/sgm/select/sgof_sgm_select_row.sv
../../../rtl/sgm/select/sgof_sgm_select.sv
sgof_sgm_formal_head.sv
sgof_sgm_select_order_prop.sv
sgof_sgm_select_formal_top.sv
