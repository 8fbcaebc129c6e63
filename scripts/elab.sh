#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops, undriven or multiply driven nets.
set -euo pipefail
build=$1
out=$2
top=ctg_rsp_${build}
log=$out/${build}.log
mkdir -p "$out"

# The clock gate model is the one intended latch.
yosys -q -l "$log" -p "
  read_slang --top $top -F rtl/${build}.f
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %% */t:ctg_clock_gate %d
  check -assert
  stat
" || { echo "elab $build: FAILED, see $log"; tail -30 "$log"; exit 1; }

grep -q "Found and reported 0 problems" "$log" || { echo "elab $build: check summary missing in $log"; exit 1; }
echo "elab $build: no latch, loop, undriven or multiply driven net"
