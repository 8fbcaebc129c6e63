#!/usr/bin/env bash
# Elaborate ctg_fft_core with illegal sizes and pass only when its own size check refuses them.
set -u
root=$1
log2_min=$2
log2_max=$3
rtl=$root/rtl
output=$(verilator --lint-only -Wno-fatal -GLOG2_MIN="$log2_min" -GLOG2_MAX="$log2_max" --top-module ctg_fft_core \
  "$rtl/pkg/ctg_pkg.sv" "$rtl"/fft/*_pkg.sv $(ls "$rtl"/fft/*.sv | grep -v _pkg.sv) "$rtl"/common/*.sv 2>&1)
if grep -q "sizes must lie within" <<< "$output"; then
  echo "LOG2_MIN $log2_min, LOG2_MAX $log2_max refused by the size check"
  exit 0
fi
echo "LOG2_MIN $log2_min, LOG2_MAX $log2_max not refused by the size check"
echo "$output" | tail -n 5
exit 1
