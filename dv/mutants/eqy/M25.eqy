# =============================================================================
# M25.eqy : DMA error slots with one loop turn past the end
# =============================================================================
# {gold} and {gate} name the original and the mutated rtl folders. The
# default parameters of sgof_dma_err are the values sgof_dma passes.

[gold]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_dma_err {gold}/pkg/sgof_pkg.sv {gold}/dma/sgof_dma_err.sv
prep -top sgof_dma_err

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top sgof_dma_err {gate}/pkg/sgof_pkg.sv {gate}/dma/sgof_dma_err.sv
prep -top sgof_dma_err

[strategy sat]
use sat
depth 5
