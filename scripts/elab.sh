#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or multiply driven nets.
set -euo pipefail
build=$1
out=$2
top=ctg_rsp_${build}
log=$out/${build}.log
mkdir -p "$out"
export TMPDIR=/tmp

# The clock gate model is the one intended latch, so its module is left out of the latch check.
cat > "$out/${build}.ys" <<YOSYS
read_slang --top $top -f rtl/${build}.f
hierarchy -check -top $top
proc
tee -o $out/${build}_latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %% ctg_clock_gate/* %d
flatten
opt_clean
check -assert
tee -o $out/${build}_stat.txt stat
YOSYS
if ! yosys -q -l "$log" -s "$out/${build}.ys" > /dev/null 2>&1; then
  echo "elab $build: FAILED, see $log"
  grep -E "Warning|ERROR|Error" "$log" | head -30
  exit 1
fi

grep -q "Found and reported 0 problems" "$log" || { echo "elab $build: check summary missing in $log"; exit 1; }
echo "elab $build: no latch, loop, undriven or multiply driven net"
