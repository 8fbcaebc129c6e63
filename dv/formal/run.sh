#!/usr/bin/env bash
# Run every task of every proof under dv/formal, a few at a time, and fail unless all pass.
# Usage: run.sh BUILD_DIR [JOBS]
set -uo pipefail
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
slots=${2:-2}
limit=${FORMAL_TIMEOUT:-900}
cd "$here"

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" > /dev/null || { echo "ERROR formal: $tool is not on PATH"; exit 1; }
done

# TASKS
began=$(date +%s)
runs=()
for sby_file in *.sby; do
  proof=${sby_file%.sby}
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -vE '^\[|^\s*$')
  [ -n "$tasks" ] || { echo "ERROR formal: $sby_file has no tasks"; exit 1; }
  for task in $tasks; do
    runs+=("$proof:$task")
  done
done

# RUNS
# Each task logs to its own folder. A time-out or an error counts as a failure.
declare -A process
for run in "${runs[@]}"; do
  proof=${run%%:*}
  task=${run#*:}
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do wait -n; done
  (
    start=$(date +%s)
    timeout "$limit" sby -f -d "$build/${proof}_$task" "$proof.sby" "$task" > "$build/${proof}_$task.log" 2>&1
    echo "$? $(($(date +%s) - start))" > "$build/${proof}_$task.status"
  ) &
  process[$run]=$!
done
wait

failed=0
printf '%-28s %-8s %-8s %s\n' proof task seconds result
for run in "${runs[@]}"; do
  proof=${run%%:*}
  task=${run#*:}
  read -r rc seconds < "$build/${proof}_$task.status"
  result=$(grep -oE 'DONE \([A-Z]+' "$build/${proof}_$task.log" | tail -1 | sed 's/DONE (//')
  [ "$rc" -eq 124 ] && result="TIMEOUT"
  [ -n "$result" ] || result="ERROR"
  printf '%-28s %-8s %-8s %s\n' "$proof" "$task" "$seconds" "$result"
  if [ "$rc" -ne 0 ] || [ "$result" != PASS ]; then
    failed=$((failed + 1))
    grep -E 'failed assertion|unreached cover|ERROR' "$build/${proof}_$task.log" | head -5 | sed 's/^/    /'
  fi
done
echo "formal: $((${#runs[@]} - failed)) passed, $failed failed, $(($(date +%s) - began)) s"
[ "$failed" -eq 0 ]
