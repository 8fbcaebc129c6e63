#!/usr/bin/env bash
set -uo pipefail

usage() {
  echo "usage: dv/gate/run.sh NETLIST BUILD_DIR [all|harness|xcheck]" >&2
  exit 2
}

[ $# -ge 2 ] && [ $# -le 3 ] || usage
netlist=$1
steps=${3:-all}
case $steps in
  all | harness | xcheck) ;;
  *) usage ;;
esac
mkdir -p "$2" || exit 1
out=$(cd "$2" && pwd)
root=$(cd "$(dirname "$0")/../.." && pwd)
top=ctg_rsp_head
test_case=gate_stream_short
seed=${SEED:-1}
jobs=${JOBS:-3}
x_cycles=${GATE_X_CYCLES:-4096}
summary=$out/summary.txt

fail() {
  echo "gate: $*" | tee -a "$summary" >&2
  exit 1
}

: > "$summary"

# TOOLS AND INPUTS
for tool in yosys verilator iverilog vvp g++ make; do
  command -v "$tool" > /dev/null || fail "$tool is not installed"
done
[ -x /usr/bin/time ] || fail "GNU time (/usr/bin/time) is not installed"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

cell_models=()
for group in AO INVBUF OA SEQ SIMPLE; do
  model=$(ls "$cell_dir"/asap7sc7p5t_"$group"_RVT_*.v 2> /dev/null)
  [ "$(echo "$model" | grep -c .)" -eq 1 ] || fail "no single $group RVT cell model in $cell_dir"
  cell_models+=("$model")
done
[ -f "$cell_dir/empty.v" ] || fail "no $cell_dir/empty.v"

# The Liberty views of the WC corner, which synthesis mapped against
liberty_files=()
for group in AO INVBUF OA SEQ SIMPLE; do
  liberty=$(ls "$lib_dir"/asap7sc7p5t_"$group"_RVT_SS_nldm_*.lib* 2> /dev/null)
  [ "$(echo "$liberty" | grep -c .)" -eq 1 ] || fail "no single $group RVT SS Liberty file in $lib_dir"
  liberty_files+=("$liberty")
done

macro_models=("$root"/syn/models/*.v)
[ -f "${macro_models[0]}" ] || fail "no macro models in syn/models"

[ -s "$netlist" ] || fail "no netlist at $netlist (make synth writes it)"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
grep -q "^module $top(" "$netlist" || fail "$netlist holds no module $top"

# FIGURES
# Wall time in seconds and peak resident memory of the largest process in MiB, per step, with
# the step's output in its log
measure() {
  local step=$1
  local log=$2
  shift 2
  /usr/bin/time -f "%e %M" -o "$out/$step.time" "$@" > "$log" 2>&1
  local status=$?
  read -r seconds kib < <(tail -1 "$out/$step.time")
  printf "%-18s %9.0f s %7d MiB  exit %d\n" "$step" "$seconds" $((kib / 1024)) "$status" | tee -a "$summary"
  return $status
}

cells=$(grep -cE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' "$netlist")
macros=$(grep -cE '^ +fake(ram|regfile)[0-9]*_[0-9x]+ ' "$netlist")
{
  echo "netlist $netlist"
  echo "netlist cells $cells, macros $macros"
  echo "harness tree $(git -C "$root" rev-parse --short HEAD 2> /dev/null || echo unknown), seed $seed"
} | tee -a "$summary"

# HARNESS ON THE NETLIST
# The cells take their functions from the Liberty views, because Verilator reads no UDP
# table. The flattened netlist keeps every cell as its gates and every macro as its model.
run_harness() {
  local dir=$out/harness
  local flat=$dir/${top}_flat.v
  local binary=$dir/obj/ctg_gate_tests
  mkdir -p "$dir"
  rm -f "$binary"

  local script=$dir/flatten.ys
  {
    for liberty in "${liberty_files[@]}"; do
      echo "read_liberty -ignore_miss_func $liberty"
    done
    for model in "${macro_models[@]}"; do
      echo "read_verilog $model"
    done
    echo "proc"
    echo "read_verilog $netlist"
    echo "hierarchy -check -top $top"
    echo "flatten"
    echo "select -assert-none t:*_ASAP7_75t_R"
    echo "opt_clean -purge"
    echo "tee -o $dir/flat_stat.txt stat"
    echo "write_verilog -noattr $flat"
  } > "$script"
  measure flatten "$dir/flatten.log" yosys -q -s "$script" || {
    tail -20 "$dir/flatten.log"
    return 1
  }

  measure model_library "$dir/model.log" make --no-print-directory -C "$root/dv/unit/model" \
    BUILD="$out/model" "$out/model/libctg_model.a" || {
    tail -20 "$dir/model.log"
    return 1
  }

  # Verilator holds its whole netlist in memory until the end of a --build, so the C++ is
  # built by a separate make. The netlist's initial and settle code is as large as its
  # evaluation code but runs once, so it is compiled without optimization.
  local flags="-std=c++17 -I$root/dv/harness -I$root/dv/tests -I$root/dv/model -I$root/dv/scene"
  measure verilator "$dir/verilator.log" verilator --cc --exe --x-assign unique \
    --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O3 --output-groups 0 \
    -CFLAGS "$flags" -CFLAGS -DCTG_BUILD_HEAD --top-module "$top" "$flat" \
    --Mdir "$dir/obj" -o ctg_gate_tests \
    "$root"/dv/harness/*.cpp "$root/dv/tests/common.cpp" "$root/dv/gate/test_gate.cpp" \
    "$out/model/libctg_model.a" || {
    grep -m 20 -E "%Error" "$dir/verilator.log"
    return 1
  }
  measure cxx_build "$dir/cxx.log" make --no-print-directory -C "$dir/obj" -f V$top.mk \
    -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O0 || {
    grep -m 20 -E "error" "$dir/cxx.log"
    return 1
  }

  measure harness_run "$dir/$test_case.log" "$binary" --test "$test_case" --seed "$seed" \
    --out "$dir" +verilator+rand+reset+2 +verilator+seed+"$seed"
  local status=$?
  sed 's/^/  /' "$dir/$test_case.log" | tee -a "$summary"
  [ $status -eq 0 ] && grep -q "^PASS $test_case " "$dir/$test_case.log"
}

# NETLIST FROM X IN ICARUS
# The cell models start every flop and latch at X, and the macro models start their words
# and read registers at X.
run_xcheck() {
  local dir=$out/xcheck
  mkdir -p "$dir"
  rm -f "$dir/x.vvp"
  measure icarus_compile "$dir/compile.log" iverilog -g2012 -s ctg_gate_x_tb -o "$dir/x.vvp" \
    "$root/dv/gate/ctg_gate_x_tb.sv" "$netlist" "${macro_models[@]}" "${cell_models[@]}" \
    "$cell_dir/empty.v" || {
    grep -v "sorry: ifnone" "$dir/compile.log" | head -20
    return 1
  }

  # The cell models' specify blocks use ifnone on edge paths, which Icarus does not take.
  # Path delays are not simulated anyway, so only those notes are let through.
  if grep -v "sorry: ifnone with an edge-sensitive path" "$dir/compile.log" |
    grep -qE "sorry|warning: Port .* expects"; then
    grep -v "sorry: ifnone" "$dir/compile.log" | grep -E -A1 "sorry|expects" | head -20
    echo "gate: unexpected compiler message, see $dir/compile.log"
    return 1
  fi

  measure icarus_run "$dir/run.log" vvp -n "$dir/x.vvp" +cycles="$x_cycles"
  local status=$?
  grep -vE '\$finish called|^cycle [0-9]+ after reset' "$dir/run.log" | sed 's/^/  /' |
    tee -a "$summary"
  [ $status -eq 0 ] && grep -q "^PASS x_check" "$dir/run.log"
}

result=0
if [ "$steps" != xcheck ]; then
  if run_harness; then
    echo "PASS harness: $test_case on the netlist" | tee -a "$summary"
  else
    echo "FAIL harness: $test_case on the netlist, logs in $out/harness" | tee -a "$summary"
    result=1
  fi
fi
if [ "$steps" != harness ]; then
  if run_xcheck; then
    echo "PASS xcheck: control outputs known after reset from X" | tee -a "$summary"
  else
    echo "FAIL xcheck: logs in $out/xcheck" | tee -a "$summary"
    result=1
  fi
fi
exit $result
