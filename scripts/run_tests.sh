#!/usr/bin/env bash
# Run the test suites, sum their closing lines and apply the known-issue list.
set -uo pipefail
build=${1:-build}
group=${2:-all}
known_file=dv/tests/known_issues.txt

# Every folder under dv/unit with a Makefile is a suite, so new units join without a change here.
unit_suites=$(for makefile in dv/unit/*/Makefile; do dirname "$makefile"; done | grep -vx dv/unit/model)
model_suites="dv/unit/model"
top_suites="dv/tests"
case $group in
  unit-test) suites=$unit_suites ;;
  model-test) suites=$model_suites ;;
  top-test) suites=$top_suites ;;
  *) suites="$top_suites $unit_suites $model_suites" ;;
esac

known=()
if [ -f "$known_file" ]; then
  while read -r name _; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && known+=("$name")
  done < "$known_file"
fi

is_known() {
  local name=$1 item
  for item in "${known[@]}"; do [ "$item" = "$name" ] && return 0; done
  return 1
}

total_pass=0
total_fail=0
total_known=0
status=0
mkdir -p "$build/logs"

# BUILD SETTINGS
# Verilator's makefiles compile through ccache when it is installed, with the cache in the build folder.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_BASEDIR=$PWD
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
export JOBS=${JOBS:-$(nproc)}
slots=${SUITE_JOBS:-$(nproc)}

# Suites run side by side, at most one per core, each logging to its own file, and are read in
# order afterwards. The top-level suite is listed first because it takes longest.
declare -A exit_code
declare -A process
declare -A suite_of
for suite in $suites; do
  name=$(echo "$suite" | tr '/' '_')
  [ -f "$suite/Makefile" ] || continue
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n -p done_pid
    exit_code[${suite_of[$done_pid]}]=$?
  done
  make --no-print-directory -C "$suite" test BUILD="$build/$name" > "$build/logs/$name.log" 2>&1 &
  process[$suite]=$!
  suite_of[$!]=$suite
done
for suite in $suites; do
  [ -n "${process[$suite]:-}" ] || continue
  [ -n "${exit_code[$suite]:-}" ] && continue
  wait "${process[$suite]}"
  exit_code[$suite]=$?
done

for suite in $suites; do
  name=$(echo "$suite" | tr '/' '_')
  log=$build/logs/$name.log
  if [ ! -f "$suite/Makefile" ]; then
    echo "MISSING $suite: no Makefile"
    status=1
    continue
  fi
  rc=${exit_code[$suite]}
  closing=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -z "$closing" ]; then
    echo "ERROR $suite: no closing line (exit $rc), see $log"
    tail -20 "$log"
    status=1
    continue
  fi
  passed=$(echo "$closing" | sed -E 's/^([A-Za-z]+: )?([0-9]+) passed.*/\2/')
  failed=$(echo "$closing" | sed -E 's/^([A-Za-z]+: )?[0-9]+ passed, ([0-9]+) failed.*/\2/')
  unknown_fail=0
  suite_known=0
  while read -r _ test_name _; do
    [ -z "$test_name" ] && continue
    if is_known "$test_name"; then
      suite_known=$((suite_known + 1))
      echo "KNOWN ISSUE $test_name (listed in $known_file)"
    else
      unknown_fail=$((unknown_fail + 1))
      echo "FAIL $test_name"
    fi
  done < <(grep -E '^FAIL ' "$log")
  # A suite that failed without naming its failures counts as failed.
  if [ "$failed" -gt 0 ] && [ "$((unknown_fail + suite_known))" -eq 0 ]; then
    unknown_fail=$failed
  fi
  if [ $rc -ne 0 ] && [ "$failed" -eq 0 ]; then
    echo "ERROR $suite: exit $rc with no failed test, see $log"
    tail -20 "$log"
    status=1
  fi
  echo "$suite: $closing"
  total_pass=$((total_pass + passed))
  total_fail=$((total_fail + unknown_fail))
  total_known=$((total_known + suite_known))
done

echo "known issues failing as listed: $total_known"
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ] && [ $status -eq 0 ]
