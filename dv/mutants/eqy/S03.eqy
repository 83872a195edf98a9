# =============================================================================
# S03.eqy : stereo sequencer with one buffer check turn past the end
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders. The
# mutated loop does not depend on the parameters, so the defaults are read.
# Both sides are flattened and optimized the same way first.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports --top sgof_sgm_seq {gold}/pkg/sgof_pkg.sv {gold}/sgm/pkg/sgof_sgm_pkg.sv {gold}/sgm/if/sgof_sgm_job_if.sv {gold}/sgm/if/sgof_sgm_ctl_if.sv {gold}/if/sgof_dma_cmd_if.sv {gold}/if/sgof_dma_ctl_if.sv {gold}/sgm/seq/sgof_sgm_seq.sv
prep -top sgof_sgm_seq
flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports --top sgof_sgm_seq {gate}/pkg/sgof_pkg.sv {gate}/sgm/pkg/sgof_sgm_pkg.sv {gate}/sgm/if/sgof_sgm_job_if.sv {gate}/sgm/if/sgof_sgm_ctl_if.sv {gate}/if/sgof_dma_cmd_if.sv {gate}/if/sgof_dma_ctl_if.sv {gate}/sgm/seq/sgof_sgm_seq.sv
prep -top sgof_sgm_seq
flatten
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
