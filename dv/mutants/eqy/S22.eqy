# =============================================================================
# S22.eqy : path lane minimum with a wider result
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders. The lane
# has no parameters.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_sgm_agg_lane {gold}/pkg/sgof_pkg.sv {gold}/sgm/pkg/sgof_sgm_pkg.sv {gold}/sgm/agg/sgof_sgm_agg_pkg.sv {gold}/sgm/agg/sgof_sgm_agg_lane.sv
prep -top sgof_sgm_agg_lane

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_sgm_agg_lane {gate}/pkg/sgof_pkg.sv {gate}/sgm/pkg/sgof_sgm_pkg.sv {gate}/sgm/agg/sgof_sgm_agg_pkg.sv {gate}/sgm/agg/sgof_sgm_agg_lane.sv
prep -top sgof_sgm_agg_lane

[strategy sat]
use sat
depth 5
