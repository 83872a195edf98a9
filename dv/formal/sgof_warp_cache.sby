# =============================================================================
# sgof_warp_cache.sby : read cache rule of sgof_warp_tag
# =============================================================================

[tasks]
cache_prove prove
cache_cover cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top sgof_warp_cache_formal_top -G MAX_WIDTH=128 -G LAT_DEPTH=2 -G FILL_DEPTH=2 sgof_pkg.sv sgof_warp_pkg.sv sgof_warp_tag.sv sgof_warp_cache_prop.sv sgof_warp_cache_formal_top.sv
hierarchy -top sgof_warp_cache_formal_top
proc
prep -top sgof_warp_cache_formal_top
memory_map -formal
opt -fast

[files]
../../rtl/pkg/sgof_pkg.sv
../../rtl/warp/sgof_warp_pkg.sv
../../rtl/warp/sgof_warp_tag.sv
sgof_warp_cache_prop.sv
sgof_warp_cache_formal_top.sv
