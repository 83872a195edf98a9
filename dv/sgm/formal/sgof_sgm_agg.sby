# =============================================================================
# sgof_sgm_agg.sby : path RAM and skew buffer proofs of the aggregator
# =============================================================================

[tasks]
sgm_line_prove line prove
sgm_skew_prove skew prove
sgm_read_cover all cover
sgm_job_cover  job cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
all: depth 180
job: depth 650

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
line: read_slang --top sgof_sgm_agg_formal_top -G CHECK_LINE=1 -G CHECK_SKEW=0 sgof_pkg.sv sgof_sgm_pkg.sv sgof_sgm_ctl_if.sv sgof_sgm_cost_if.sv sgof_sgm_sum_if.sv sgof_ram_sp.sv sgof_fifo.sv sgof_sgm_agg_pkg.sv sgof_sgm_agg_port.sv sgof_sgm_agg_lane.sv sgof_sgm_agg_left.sv sgof_sgm_agg_upper.sv sgof_sgm_agg.sv sgof_sgm_formal_head.sv sgof_sgm_agg_ram_prop.sv sgof_sgm_agg_formal_top.sv
skew: read_slang --top sgof_sgm_agg_formal_top -G CHECK_LINE=0 -G CHECK_SKEW=1 sgof_pkg.sv sgof_sgm_pkg.sv sgof_sgm_ctl_if.sv sgof_sgm_cost_if.sv sgof_sgm_sum_if.sv sgof_ram_sp.sv sgof_fifo.sv sgof_sgm_agg_pkg.sv sgof_sgm_agg_port.sv sgof_sgm_agg_lane.sv sgof_sgm_agg_left.sv sgof_sgm_agg_upper.sv sgof_sgm_agg.sv sgof_sgm_formal_head.sv sgof_sgm_agg_ram_prop.sv sgof_sgm_agg_formal_top.sv
all: read_slang --top sgof_sgm_agg_formal_top -G CHECK_LINE=1 -G CHECK_SKEW=1 -G DENSE=1 -G JOB_END=0 sgof_pkg.sv sgof_sgm_pkg.sv sgof_sgm_ctl_if.sv sgof_sgm_cost_if.sv sgof_sgm_sum_if.sv sgof_ram_sp.sv sgof_fifo.sv sgof_sgm_agg_pkg.sv sgof_sgm_agg_port.sv sgof_sgm_agg_lane.sv sgof_sgm_agg_left.sv sgof_sgm_agg_upper.sv sgof_sgm_agg.sv sgof_sgm_formal_head.sv sgof_sgm_agg_ram_prop.sv sgof_sgm_agg_formal_top.sv
job: read_slang --top sgof_sgm_agg_formal_top -G CHECK_LINE=0 -G CHECK_SKEW=0 -G DENSE=1 sgof_pkg.sv sgof_sgm_pkg.sv sgof_sgm_ctl_if.sv sgof_sgm_cost_if.sv sgof_sgm_sum_if.sv sgof_ram_sp.sv sgof_fifo.sv sgof_sgm_agg_pkg.sv sgof_sgm_agg_port.sv sgof_sgm_agg_lane.sv sgof_sgm_agg_left.sv sgof_sgm_agg_upper.sv sgof_sgm_agg.sv sgof_sgm_formal_head.sv sgof_sgm_agg_ram_prop.sv sgof_sgm_agg_formal_top.sv
hierarchy -top sgof_sgm_agg_formal_top
proc

# Path words are free, only the RAM addresses and enables are checked
cutpoint w:*u_ram.rdata_o w:*u_ram.wdata_i
prep -top sgof_sgm_agg_formal_top
memory_map -formal
opt -fast

# Drop the unused word bits of the staging FIFOs
splitcells
opt_clean -purge
stat

[files]
../../../rtl/pkg/sgof_pkg.sv
../../../rtl/sgm/pkg/sgof_sgm_pkg.sv
../../../rtl/sgm/if/sgof_sgm_ctl_if.sv
../../../rtl/sgm/if/sgof_sgm_cost_if.sv
../../../rtl/sgm/if/sgof_sgm_sum_if.sv
../../../rtl/common/sgof_ram_sp.sv
../../../rtl/common/sgof_fifo.sv
../../../rtl/sgm/agg/sgof_sgm_agg_pkg.sv
../../../rtl/sgm/agg/sgof_sgm_agg_port.sv
../../../rtl/sgm/agg/sgof_sgm_agg_lane.sv
../../../rtl/sgm/agg/sgof_sgm_agg_left.sv
../../../rtl/sgm/agg/sgof_sgm_agg_upper.sv
../../../rtl/sgm/agg/sgof_sgm_agg.sv
sgof_sgm_formal_head.sv
sgof_sgm_agg_ram_prop.sv
sgof_sgm_agg_formal_top.sv
