#!/usr/bin/env bash
# Count the direct loads and the same-cycle reach of every input bit of one unit.
# Usage: scripts/unit_loads.sh UNIT OUT_DIR [PORT_REGEX] [FILE_LIST] ["NAME VALUE ..."]
# OUT_DIR/loads.txt gets one line per input port, for its bit with the largest reach.
set -euo pipefail
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
unit=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
ports=${3:-.}
list=${4:-$root/rtl/full.f}
params=${5:-}

# Top parameters as for make synth-unit, one -G option per pair
overrides=""
set -- $params
while [ $# -gt 0 ]; do
  [ $# -ge 2 ] || { echo "ERROR unit_loads: parameter $1 has no value"; exit 1; }
  overrides="$overrides -G $1=$2"
  shift 2
done

for tool in yosys python3; do
  command -v "$tool" > /dev/null || { echo "ERROR unit_loads: $tool is not on PATH"; exit 1; }
done

files=$(sed -e 's://.*::' "$list" | grep '\.sv' | sed "s:^:$root/:" | tr '\n' ' ')

# NETLIST
# Macros stay black boxes, memories become flops, and every other cell a generic gate.
yosys -q -m slang -l "$out/yosys.log" -p "
read_verilog -lib $root/syn/models/*.v
read_slang -D CTG_ASAP7_MACROS$overrides --top $unit $files
hierarchy -top $unit
proc; flatten; opt_clean; opt; memory -nomap; memory_map; opt; wreduce; opt_clean
techmap; opt -fast; opt_clean -purge
write_json $out/net.json"

python3 "$root/scripts/unit_loads.py" "$out/net.json" "$unit" "$ports" > "$out/loads.txt"
cat "$out/loads.txt"
