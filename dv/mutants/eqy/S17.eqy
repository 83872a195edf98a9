# =============================================================================
# S17.eqy : census window with one window row past the end
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders. The
# mutated loop does not depend on Rows, so the default is read.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_sgm_census_window {gold}/pkg/sgof_pkg.sv {gold}/sgm/pkg/sgof_sgm_pkg.sv {gold}/sgm/census/sgof_sgm_census_window.sv
prep -top sgof_sgm_census_window

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_sgm_census_window {gate}/pkg/sgof_pkg.sv {gate}/sgm/pkg/sgof_sgm_pkg.sv {gate}/sgm/census/sgof_sgm_census_window.sv
prep -top sgof_sgm_census_window

[strategy sat]
use sat
depth 5
