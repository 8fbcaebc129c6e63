#!/usr/bin/env bash
set -uo pipefail

usage() {
  echo "usage: dv/gate/run.sh NETLIST BUILD_DIR [all|harness|xcheck]" >&2
  echo "       dv/gate/run.sh --rtl head|full BUILD_DIR" >&2
  exit 2
}

[ $# -ge 2 ] && [ $# -le 3 ] || usage
root=$(cd "$(dirname "$0")/../.." && pwd)
seed=${SEED:-1}
jobs=${JOBS:-3}
x_cycles=${GATE_X_CYCLES:-4096}
harness_sources=("$root"/dv/harness/*.cpp "$root/dv/tests/common.cpp" "$root/dv/tests/backend_check.cpp"
  "$root/dv/gate/test_gate.cpp")
cxx_flags="-std=c++17 -I$root/dv/harness -I$root/dv/tests -I$root/dv/model -I$root/dv/scene"

# BUILD SETTINGS
set_build() {
  case $1 in
    head)
      top=ctg_rsp_head
      test_case=gate_stream_short
      build_define=CTG_BUILD_HEAD
      x_define=()
      ;;
    full)
      top=ctg_rsp_full
      test_case=gate_full_short
      build_define=CTG_BUILD_FULL
      x_define=(-DCTG_GATE_FULL)
      ;;
    *) usage ;;
  esac
}

# RTL REFERENCE
# The gate cases on the RTL with the bound checkers, as the RTL harness builds them. The run
# gives the reference for the netlist run and needs no netlist.
if [ "$1" = --rtl ]; then
  [ $# -eq 3 ] || usage
  set_build "$2"
  mkdir -p "$3" || exit 1
  out=$(cd "$3" && pwd)/rtl_$2
  mkdir -p "$out"
  binary=$out/obj/ctg_gate_rtl_tests
  rm -f "$binary"
  make --no-print-directory -C "$root/dv/unit/model" BUILD="$out/model" "$out/model/libctg_model.a" \
    > "$out/model.log" 2>&1 || {
    tail -20 "$out/model.log"
    echo "FAIL rtl: model library, see $out/model.log"
    exit 1
  }
  (cd "$root" && verilator --cc --exe --build --build-jobs "$jobs" --assert --x-assign unique \
    --x-initial unique -Wno-fatal -O3 --output-groups 0 -CFLAGS "$cxx_flags" -MAKEFLAGS OPT_FAST=-O1 \
    -CFLAGS -D$build_define --top-module "$top" -f "rtl/$2.f" -f "rtl/sva_$2.f" --Mdir "$out/obj" \
    -o ctg_gate_rtl_tests "${harness_sources[@]}" "$out/model/libctg_model.a") > "$out/build.log" 2>&1 || {
    grep -m 20 -E "%Error|error" "$out/build.log"
    echo "FAIL rtl: harness build, see $out/build.log"
    exit 1
  }
  "$binary" --test "$test_case" --seed "$seed" --out "$out" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    > "$out/$test_case.log" 2>&1
  status=$?
  cat "$out/$test_case.log"
  [ $status -eq 0 ] && grep -q "^PASS $test_case " "$out/$test_case.log" || {
    echo "FAIL rtl: $test_case on the RTL of $top"
    exit 1
  }
  exit 0
fi

netlist=$1
steps=${3:-all}
case $steps in
  all | harness | xcheck) ;;
  *) usage ;;
esac
mkdir -p "$2" || exit 1
out=$(cd "$2" && pwd)
summary=$out/summary.txt

fail() {
  echo "gate: $*" | tee -a "$summary" >&2
  echo "FAIL gate: nothing was simulated" | tee -a "$summary"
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

# The build follows the top that the netlist holds
tops=$(grep -oE '^module ctg_rsp_(head|full)\(' "$netlist" | sort -u)
case $tops in
  "module ctg_rsp_head(") set_build head ;;
  "module ctg_rsp_full(") set_build full ;;
  "") fail "$netlist holds neither ctg_rsp_head nor ctg_rsp_full" ;;
  *) fail "$netlist holds both tops" ;;
esac

cells=$(grep -cE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' "$netlist")
macros=$(grep -cE '^ +fake(ram|regfile)[0-9]*_[0-9x]+ ' "$netlist")
{
  echo "netlist $netlist"
  echo "top $top, case $test_case"
  echo "netlist cells $cells, macros $macros"
  echo "harness tree $(git -C "$root" rev-parse --short HEAD 2> /dev/null || echo unknown), seed $seed"
} | tee -a "$summary"

# MEMORY ESTIMATES
# Peak MiB per million cells of each step, from the head netlist of 849,421 cells (flattening
# 9,924 MiB, Verilator 12,620, one C++ job 947, Icarus compile 9,574 and run 3,542). The full
# netlist's steps are refused below their estimate, because on this machine a step that runs
# out of memory is killed after hours. The head build's steps were measured here and run as
# they are.
declare -A per_million=([flatten]=11683 [verilator]=14857 [cxx_build]=1115 [icarus_compile]=11271
  [icarus_run]=4170)

estimate() {
  local step=$1
  local figure=$((per_million[$step] * (cells + macros) / 1000000))
  [ "$step" = cxx_build ] && figure=$((figure * jobs))
  echo "$figure"
}

available_mib() {
  awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo
}

# Fails the check when the step's estimate is above the memory the machine has free
check_memory() {
  local step=$1
  local need
  need=$(estimate "$step")
  local free
  free=$(available_mib)
  [ -n "$free" ] || {
    echo "gate: MemAvailable not found in /proc/meminfo" | tee -a "$summary"
    return 1
  }
  if [ "$top" = ctg_rsp_full ] && [ "$need" -gt "$free" ]; then
    echo "gate: $step of the full netlist needs an estimated $need MiB, and MemAvailable is $free MiB" |
      tee -a "$summary"
    return 1
  fi
  [ "${2:-}" = note ] && echo "memory for $step: estimate $need MiB, MemAvailable $free MiB" >> "$summary"
  return 0
}

planned=()
[ "$steps" != xcheck ] && planned+=(flatten verilator cxx_build)
[ "$steps" != harness ] && planned+=(icarus_compile icarus_run)
refused=0
for step in "${planned[@]}"; do
  check_memory "$step" note || refused=1
done
if [ $refused -ne 0 ]; then
  echo "FAIL gate: the $top netlist does not fit in the memory of this machine, not run" | tee -a "$summary"
  exit 1
fi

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
  check_memory flatten || return 1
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
  check_memory verilator || return 1
  measure verilator "$dir/verilator.log" verilator --cc --exe --x-assign unique \
    --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O3 --output-groups 0 \
    -CFLAGS "$cxx_flags" -CFLAGS -D$build_define --top-module "$top" "$flat" \
    --Mdir "$dir/obj" -o ctg_gate_tests "${harness_sources[@]}" "$out/model/libctg_model.a" || {
    grep -m 20 -E "%Error" "$dir/verilator.log"
    return 1
  }

  # The Icarus steps need about as much memory as the translation, so they start once it has
  # ended and run beside the C++ build and the harness run
  start_xcheck
  check_memory cxx_build || return 1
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
  check_memory icarus_compile || return 1
  measure icarus_compile "$dir/compile.log" iverilog -g2012 "${x_define[@]}" -s ctg_gate_x_tb \
    -o "$dir/x.vvp" "$root/dv/gate/ctg_gate_x_tb.sv" "$netlist" "${macro_models[@]}" \
    "${cell_models[@]}" "$cell_dir/empty.v" || {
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

  check_memory icarus_run || return 1
  measure icarus_run "$dir/run.log" vvp -n "$dir/x.vvp" +cycles="$x_cycles"
  local status=$?
  grep -vE '\$finish called|^cycle [0-9]+ after reset' "$dir/run.log" | sed 's/^/  /' |
    tee -a "$summary"
  [ $status -eq 0 ] && grep -q "^PASS x_check" "$dir/run.log"
}

# X check in the background with its own summary, which joins the main one at the end
xcheck_pid=
start_xcheck() {
  [ "$steps" != harness ] && [ -z "$xcheck_pid" ] || return 0
  (
    summary=$out/xcheck_summary.txt
    : > "$summary"
    if run_xcheck; then
      echo "PASS xcheck: control outputs of $top known after reset from X" | tee -a "$summary"
    else
      echo "FAIL xcheck: logs in $out/xcheck" | tee -a "$summary"
      exit 1
    fi
  ) &
  xcheck_pid=$!
}

result=0
if [ "$steps" != xcheck ]; then
  if run_harness; then
    echo "PASS harness: $test_case on the $top netlist" | tee -a "$summary"
  else
    echo "FAIL harness: $test_case on the $top netlist, logs in $out/harness" | tee -a "$summary"
    result=1
  fi
fi
start_xcheck
if [ -n "$xcheck_pid" ]; then
  wait "$xcheck_pid" || result=1
  cat "$out/xcheck_summary.txt" >> "$summary"
fi
echo "total wall time $SECONDS s" | tee -a "$summary"
exit $result
