# =============================================================================
# M28.eqy : burst walker with the row-end compare widened to equal
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_dma_burst {gold}/pkg/sgof_pkg.sv {gold}/dma/sgof_dma_burst.sv
prep -top sgof_dma_burst

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_dma_burst {gate}/pkg/sgof_pkg.sv {gate}/dma/sgof_dma_burst.sv
prep -top sgof_dma_burst

[strategy sat]
use sat
depth 5
