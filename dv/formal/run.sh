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

# LONGEST FIRST
# Tasks start in the order of their seconds in scripts/test_seconds.tsv, so that a long task does
# not start last while the other slots idle. A task not listed there counts as 60 s.
declare -A seconds_of
seconds_file=$here/../../scripts/test_seconds.tsv
if [ -f "$seconds_file" ]; then
  while IFS=$'\t' read -r name seconds; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && seconds_of[$name]=$seconds
  done < "$seconds_file"
fi
mapfile -t ordered < <(for run in "${runs[@]}"; do
  printf '%s\t%s\n' "${seconds_of[formal_${run%%:*}_${run#*:}]:-60}" "$run"
done | sort -s -t$'\t' -k1,1nr | cut -f2)

# RUNS
# Each task logs to its own folder. A time-out or an error counts as a failure.
declare -A process
for run in "${ordered[@]}"; do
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
