#!/usr/bin/env bash
# =============================================================================
# run_gate.sh : RAM tiling check and gate-level job in Icarus
# =============================================================================
# Usage: run_gate.sh NETLIST OUT
set -euo pipefail
cd "$(dirname "$0")/../.."
netlist=$1
out=$2
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

# Macro tilings of both RAM wrappers against plain arrays
verilator --binary -j 2 -Wno-fatal -DSGOF_MACROS --top-module sgof_ram_tiling_tb -Mdir "$out/tiling" \
  dv/gate/sgof_ram_tiling_tb.sv rtl/common/sgof_ram_sp.sv rtl/common/sgof_ram_1r1w.sv dv/gate/models/*.sv \
  > "$out/tiling_build.log" 2>&1 || { tail -20 "$out/tiling_build.log"; exit 1; }
"$out/tiling/Vsgof_ram_tiling_tb" | tee "$out/tiling.log"
grep -q '^ram_tiling: passed' "$out/tiling.log"

# Smallest legal job: 16x16, one level, two iterations
python3 dv/model/gen_case.py translate --out "$out/case" --width 16 --height 16 --levels 1 --iters 2 \
  --max-width 320 > "$out/case.log"

# Netlist with the cell and macro models
[ -f "$netlist" ] || { echo "gate: missing netlist $netlist"; exit 1; }
iverilog -g2012 -o "$out/sim" -s sgof_gate_tb dv/gate/sgof_gate_tb.sv dv/gate/models/*.sv \
  "$cells"/*RVT*.v "$cells"/empty.v "$netlist" > "$out/compile.log" 2>&1 \
  || { tail -20 "$out/compile.log"; exit 1; }
vvp -n "$out/sim" +case_dir="$out/case" | tee "$out/sim.log"
grep -q '^gate: passed' "$out/sim.log"
