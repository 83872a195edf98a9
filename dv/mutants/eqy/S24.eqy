# =============================================================================
# S24.eqy : path RAM port with a wider part select
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders. The port
# is read at a depth of 2049 words, the least that splits it into two parts,
# with a short staging queue. The part select is the same at every depth.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -G Depth=2049 -G StageDepth=3 --top sgof_sgm_agg_port {gold}/pkg/sgof_pkg.sv {gold}/sgm/pkg/sgof_sgm_pkg.sv {gold}/sgm/agg/sgof_sgm_agg_pkg.sv {gold}/common/sgof_fifo.sv {gold}/common/sgof_ram_sp.sv {gold}/sgm/agg/sgof_sgm_agg_port.sv
prep -top sgof_sgm_agg_port

[gate]
read_slang -D SYNTHESIS --ignore-assertions -G Depth=2049 -G StageDepth=3 --top sgof_sgm_agg_port {gate}/pkg/sgof_pkg.sv {gate}/sgm/pkg/sgof_sgm_pkg.sv {gate}/sgm/agg/sgof_sgm_agg_pkg.sv {gate}/common/sgof_fifo.sv {gate}/common/sgof_ram_sp.sv {gate}/sgm/agg/sgof_sgm_agg_port.sv
prep -top sgof_sgm_agg_port

[strategy sat]
use sat
depth 5
