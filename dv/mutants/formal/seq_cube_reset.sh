#!/usr/bin/env bash
# Sequential equivalence of ctg_seq (full build) between the tree and a mutant copy of it.
# Usage: seq_cube_reset.sh ORIGINAL_TREE MUTANT_TREE WORK_DIR
#
# Both sides are read with Yosys and compared in two SAT problems after async2sync:
#   1. the ports, in a reset cycle and in the cycle after it, for any inputs;
#   2. every flop, one clock edge after the reset is released.
# Every flop of ctg_seq is reset asynchronously by core_rst_n, which the script checks, so the
# state in reset is fixed whatever came before. Once every flop agrees, both sides are the same
# machine until the next reset, which returns them to the state of problem 1. The two problems
# therefore cover every input sequence, and no depth bound is left.
# Exit 0 when both problems hold, 1 when either has a counterexample, 2 on a tool error.
set -uo pipefail
original=$(cd "$1" && pwd)
mutant=$(cd "$2" && pwd)
mkdir -p "$3"
work=$(cd "$3" && pwd)

# READ BOTH SIDES
for side in gold gate; do
  tree=$original
  [ "$side" = gate ] && tree=$mutant
  if ! (cd "$tree" && yosys -q -l "$work/read_$side.log" -p "
      read_slang -f rtl/full.f --top ctg_seq -G FULL=1
      hierarchy -top ctg_seq
      proc; flatten; opt_clean; opt_dff; opt_clean
      rename ctg_seq $side
      write_rtlil $work/$side.il" > /dev/null 2>&1); then
    echo "reading the $side side failed, see $work/read_$side.log"
    exit 2
  fi
done

# RESET OF EVERY FLOP
for side in gold gate; do
  flops=$(grep -cE '^  cell \$(adff|adffe) ' "$work/$side.il")
  other=$(grep -E '^  cell \$' "$work/$side.il" | grep -ciE '\$(dff|dffe|sdff|sdffe|sdffce|aldff|aldffe|dffsr|dffsre|ff|dlatch|adlatch|mem|mem_v2|memrd|memrd_v2|memwr|memwr_v2|meminit|meminit_v2) ')
  by_core=$(grep -cE '^    connect \\ARST \\core_rst_n$' "$work/$side.il")
  if [ "$other" -ne 0 ] || [ "$flops" -ne "$by_core" ] || [ "$flops" -eq 0 ]; then
    echo "$side: $flops flops reset by core_rst_n of $flops with a reset, $other other state cells"
    exit 2
  fi
done

# PROOFS
cat > "$work/prove.ys" << YOSYS
read_rtlil $work/gold.il
read_rtlil $work/gate.il
design -save sides

miter -equiv -flatten gold gate ports
hierarchy -top ports
async2sync
sat -verify -seq 2 -set-at 1 in_core_rst_n 0 -prove trigger 0 -show-inputs ports

design -load sides
expose -dff gold gate
miter -equiv -flatten gold gate state
hierarchy -top state
async2sync
sat -verify -seq 3 -set-at 1 in_core_rst_n 0 -set-at 2 in_core_rst_n 1 -set-at 3 in_core_rst_n 1 -prove trigger 0 -prove-skip 2 state
YOSYS
yosys -q -l "$work/prove.log" -s "$work/prove.ys" > /dev/null 2>&1
rc=$?
if grep -q "SAT proof finished - model found: FAIL" "$work/prove.log"; then
  echo "counterexample, see $work/prove.log"
  exit 1
fi
if [ $rc -ne 0 ] || [ "$(grep -c 'SAT proof finished - no model found: SUCCESS' "$work/prove.log")" -ne 2 ]; then
  echo "proof did not finish, see $work/prove.log"
  exit 2
fi
echo "ctg_seq equal at the ports in reset and the cycle after, and in every flop one edge later ($flops flops)"
exit 0
