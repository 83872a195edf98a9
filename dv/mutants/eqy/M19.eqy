# =============================================================================
# M19.eqy : sgof_seq with the wider flow_region argument
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders. Both sides
# are flattened and optimized the same way first, which leaves far fewer
# named nets to match and keeps the proof to about two minutes.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports --top sgof_seq {gold}/pkg/sgof_pkg.sv {gold}/if/sgof_job_if.sv {gold}/if/sgof_pass_if.sv {gold}/if/sgof_dma_ctl_if.sv {gold}/if/sgof_dma_cmd_if.sv {gold}/seq/sgof_seq_mul.sv {gold}/seq/sgof_seq_geom.sv {gold}/seq/sgof_seq.sv
prep -top sgof_seq
flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports --top sgof_seq {gate}/pkg/sgof_pkg.sv {gate}/if/sgof_job_if.sv {gate}/if/sgof_pass_if.sv {gate}/if/sgof_dma_ctl_if.sv {gate}/if/sgof_dma_cmd_if.sv {gate}/seq/sgof_seq_mul.sv {gate}/seq/sgof_seq_geom.sv {gate}/seq/sgof_seq.sv
prep -top sgof_seq
flatten
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
