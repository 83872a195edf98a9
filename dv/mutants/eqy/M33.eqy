# =============================================================================
# M33.eqy : Jacobi stage with one dither delay step past the end
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders. The stage
# is read at MAX_WIDTH 32 to keep its row RAMs small, because the mutated loop
# does not depend on the width. Both sides are flattened and optimized alike.
# The arrays are mapped to flops, because the partition cannot match the
# merged read ports of the record steps by name on both sides.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports -G MAX_WIDTH=32 --top sgof_iter_stage {gold}/pkg/sgof_pkg.sv {gold}/if/sgof_pass_if.sv {gold}/if/sgof_beat_if.sv {gold}/common/sgof_ram_sp.sv {gold}/common/sgof_pass_reg.sv {gold}/iter/sgof_iter_delay.sv {gold}/iter/sgof_iter_stage.sv
prep -top sgof_iter_stage
memory
flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports -G MAX_WIDTH=32 --top sgof_iter_stage {gate}/pkg/sgof_pkg.sv {gate}/if/sgof_pass_if.sv {gate}/if/sgof_beat_if.sv {gate}/common/sgof_ram_sp.sv {gate}/common/sgof_pass_reg.sv {gate}/iter/sgof_iter_delay.sv {gate}/iter/sgof_iter_stage.sv
prep -top sgof_iter_stage
memory
flatten
opt -full
opt_clean -purge

[strategy sat]
use sat
depth 5
