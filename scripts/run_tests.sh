#!/usr/bin/env bash
# Run the test suites and the top-level cases side by side, sum their results and apply the known-issue list.
# Usage: scripts/run_tests.sh BUILD_DIR [all|unit-test|model-test|top-test]
# With COVERAGE=1 every Verilator build goes through the coverage wrapper, and every suite and
# top-level case writes its counters under BUILD_DIR/coverage/data for dv/coverage/run.sh.
set -uo pipefail
build=$(mkdir -p "${1:-build}" && cd "${1:-build}" && pwd)
group=${2:-all}
coverage=${COVERAGE:-0}
root=$PWD
known_file=dv/tests/known_issues.txt
seconds_file=scripts/test_seconds.tsv

# Every folder under dv/unit with a Makefile is a suite, so new units join without a change here.
unit_suites=$(for makefile in dv/unit/*/Makefile; do dirname "$makefile"; done | grep -vx dv/unit/model)
case $group in
  unit-test) suites=$unit_suites ;;
  model-test) suites=dv/unit/model ;;
  top-test) suites=dv/tests ;;
  *) suites="dv/tests $unit_suites dv/unit/model" ;;
esac

# KNOWN ISSUES
# Each entry excuses one failure text of one top-level case in one build at one seed. An entry
# that cannot be read stops the run rather than being skipped.
known=()
if [ -f "$known_file" ]; then
  line_number=0
  while IFS= read -r line; do
    line_number=$((line_number + 1))
    [ -z "$line" ] || [ "${line:0:1}" = "#" ] && continue
    IFS=$'\t' read -r harness seed case_name text reason <<< "$line"
    if [[ ! $harness =~ ^(head|full)$ ]] || [[ ! $seed =~ ^([0-9]+|any)$ ]] || [ -z "$case_name" ] \
      || [ -z "$text" ] || [ -z "$reason" ]; then
      echo "ERROR $known_file:$line_number: not build, seed, case, failure text and reason separated by tabs"
      exit 1
    fi
    known+=("$harness"$'\t'"$seed"$'\t'"$case_name"$'\t'"$text")
  done < "$known_file"
fi

# is_listed HARNESS SEED CASE TEXT
is_listed() {
  local item
  for item in "${known[@]}"; do
    [ "$item" = "$1"$'\t'"$2"$'\t'"$3"$'\t'"$4" ] && return 0
    [ "$item" = "$1"$'\t'any$'\t'"$3"$'\t'"$4" ] && return 0
  done
  return 1
}

# known_failure HARNESS CASE LOG prints the seed and the failure texts of a failed case, and
# succeeds when each text is listed for that build and seed. The texts are the ERROR lines of the
# binary's log and the reason of its own FAIL line when that is more than a count of failed
# checks. A crash or a time-out leaves no such FAIL line, so it is never excused.
known_failure() {
  local harness=$1 name=$2 log=$3 binary_log seed reason text
  local -a texts
  binary_log=$(sed -nE "s/^FAIL $name \(ctg_${harness}_tests, exit 1\), last lines of (.*):\$/\1/p" "$log")
  [ -n "$binary_log" ] && [ -f "$binary_log" ] || return 1
  seed=$(sed -nE "s/^RUN  $name \($harness build, seed ([0-9]+)\)\$/\1/p" "$binary_log")
  reason=$(sed -nE "s/^FAIL $name \([0-9.]+ s\): //p" "$binary_log")
  [ -n "$seed" ] && [ -n "$reason" ] || return 1
  mapfile -t texts < <(sed -n 's/^ERROR: //p' "$binary_log")
  [[ $reason =~ ^[0-9]+\ checks?\ failed$ ]] || texts+=("${reason% (after *)}")
  [ ${#texts[@]} -gt 0 ] || return 1
  echo "$seed"
  for text in "${texts[@]}"; do
    is_listed "$harness" "$seed" "$name" "$text" || return 1
    echo "$text"
  done
}

# BUILD SETTINGS
# Verilator's makefiles compile through ccache when it is installed, with the cache in the build folder.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
export JOBS=${JOBS:-$(nproc)}
slots=${SUITE_JOBS:-$(nproc)}

# Coverage builds live in their own folders, so a plain binary never stands in for an instrumented one.
folder=$build
data=""
if [ "$coverage" = 1 ]; then
  export VERILATOR=$root/dv/coverage/verilator_cov.sh
  folder=$build/coverage
  data=$build/coverage/data
  rm -rf "$data"
  mkdir -p "$data"
fi
logs=$build/logs
rm -rf "$logs/cases"
mkdir -p "$logs/cases"
: > "$logs/times.tsv"

# JOBS
# Each job is a command with the job it waits for. They start in list order as slots free up,
# one slot per core: the model library and the two top-level builds first, then the suites and
# cases longest first by the seconds of scripts/test_seconds.tsv, so that no long job starts at
# the end while the other cores idle.
names=()
declare -A command_of after_of data_of started_at state exit_code name_of_pid

# add_job NAME COMMAND [AFTER] [COUNTER_FOLDER]
add_job() {
  names+=("$1")
  command_of[$1]=$2
  after_of[$1]=${3:-}
  data_of[$1]=${4:-}
  state[$1]=waiting
}

top_binary() { echo "$folder/dv_tests/$1/ctg_$1_tests"; }

top=0
units=()
model=0
for suite in $suites; do
  case $suite in
    dv/tests) top=1 ;;
    dv/unit/model) model=1 ;;
    *) units+=("$suite") ;;
  esac
done

if [ $top = 1 ] || [ $model = 1 ]; then
  add_job model_library "make --no-print-directory -C dv/unit/model -j$JOBS BUILD=$folder/model $folder/model/libctg_model.a"
fi
top_cases=()
if [ $top = 1 ]; then
  for harness in head full; do
    # A stale binary never stands in for a failed build.
    add_job "build_$harness" "make --no-print-directory -C dv/tests $harness BUILD=$folder/dv_tests \
      MODEL_BUILD=$folder/model || { rm -f $(top_binary $harness); exit 1; }" model_library
  done
  mapfile -t top_cases < <(make --no-print-directory -s -C dv/tests ci-cases)
  if [ ${#top_cases[@]} -eq 0 ]; then
    echo "ERROR dv/tests: no top-level case listed"
    exit 1
  fi
fi
for suite in "${units[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  counters=${data:+$data/$name}
  add_job "$name" "CTG_COVERAGE_DIR=$counters make --no-print-directory -C $suite test BUILD=$folder/$name" \
    "" "$counters"
done
if [ $model = 1 ]; then
  add_job dv_unit_model "make --no-print-directory -C dv/unit/model test BUILD=$folder/model" model_library
fi
for entry in "${top_cases[@]}"; do
  harness=${entry%%:*}
  case_name=${entry#*:}
  counters=${data:+$data/dv_tests/${harness}_$case_name}
  add_job "case_${harness}_$case_name" "CTG_COVERAGE_DIR=$counters make --no-print-directory -s -C dv/tests \
    run-case CASE=$entry BUILD=$folder/dv_tests" "build_$harness" "$counters"
done

# LONGEST FIRST
declare -A seconds_of
if [ -f "$seconds_file" ]; then
  while IFS=$'\t' read -r name seconds; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && seconds_of[$name]=$seconds
  done < "$seconds_file"
fi
builds=()
for name in "${names[@]}"; do
  case $name in model_library | build_*) builds+=("$name") ;; esac
done
mapfile -t others < <(for name in "${names[@]}"; do
  case $name in model_library | build_*) ;; *) printf '%s\t%s\n' "${seconds_of[$name]:-60}" "$name" ;; esac
done | sort -s -t$'\t' -k1,1nr | cut -f2)
names=("${builds[@]}" "${others[@]}")

# times.tsv gets the wall seconds and the CPU seconds (user and system) of each job. The CPU time
# comes from the job's own shell, which prints its children's times when it exits.
cpu_seconds() {
  sed -n 2p "$1" 2> /dev/null | awk '{
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m"); sub(/s$/, "", part[2]); total += part[1] * 60 + part[2]
    }
    printf "%.0f", total
  }'
}

finish() {
  local pid=$1 rc=$2 name=${name_of_pid[$1]}
  exit_code[$name]=$rc
  state[$name]=done
  printf '%s\t%s\t%s\t%s\n' "$name" "$rc" "$(($(date +%s) - ${started_at[$name]}))" \
    "$(cpu_seconds "$logs/cases/$name.cpu")" >> "$logs/times.tsv"
}

running=0
remaining=${#names[@]}
while [ $remaining -gt 0 ]; do
  launched=0
  if [ $running -lt "$slots" ]; then
    for name in "${names[@]}"; do
      [ "${state[$name]}" = waiting ] || continue
      after=${after_of[$name]}
      if [ -n "$after" ] && [ -n "${state[$after]:-}" ] && [ "${state[$after]}" != done ]; then
        continue
      fi
      [ -n "${data_of[$name]}" ] && mkdir -p "${data_of[$name]}"
      bash -c "trap 'times > $logs/cases/$name.cpu' EXIT; ${command_of[$name]}" \
        > "$logs/cases/$name.log" 2>&1 &
      name_of_pid[$!]=$name
      started_at[$name]=$(date +%s)
      state[$name]=running
      running=$((running + 1))
      launched=1
      break
    done
  fi
  [ $launched = 1 ] && continue
  if [ $running -eq 0 ]; then
    echo "ERROR $remaining jobs wait for jobs that never ran"
    exit 1
  fi
  wait -n -p done_pid
  rc=$?
  finish "$done_pid" "$rc"
  running=$((running - 1))
  remaining=$((remaining - 1))
done

# RESULTS
# The top-level cases are gathered into one log in list order, closed by the suite's own totals.
# A failed case is excused only when known_failure finds each of its failure texts listed.
declare -A known_of
top_messages=()
top_known=0
top_unknown=0
if [ $top = 1 ]; then
  top_log=$logs/dv_tests.log
  cat "$logs/cases/build_head.log" "$logs/cases/build_full.log" > "$top_log"
  passed=0
  failed=0
  for entry in "${top_cases[@]}"; do
    harness=${entry%%:*}
    case_name=${entry#*:}
    log=$logs/cases/case_${harness}_$case_name.log
    grep -vE '^[0-9]+ passed, [0-9]+ failed$' "$log" >> "$top_log"
    line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
    if [ -z "$line" ]; then
      echo "FAIL $case_name ($harness, no result line)" >> "$top_log"
      top_messages+=("FAIL $case_name ($harness, no result line)")
      failed=$((failed + 1))
      top_unknown=$((top_unknown + 1))
      continue
    fi
    passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
    case_failed=$(echo "$line" | cut -d' ' -f3)
    failed=$((failed + case_failed))
    [ "$case_failed" -eq 0 ] && continue
    if listed=$(known_failure "$harness" "$case_name" "$log"); then
      known_of[case_${harness}_$case_name]=1
      top_known=$((top_known + case_failed))
      seed=$(head -1 <<< "$listed")
      while IFS= read -r text; do
        top_messages+=("KNOWN ISSUE $case_name ($harness, seed $seed): $text")
      done < <(tail -n +2 <<< "$listed")
    else
      top_unknown=$((top_unknown + case_failed))
      top_messages+=("FAIL $case_name ($harness)")
    fi
  done
  echo "$passed passed, $failed failed" >> "$top_log"
  exit_code[dv_tests]=$([ $failed -eq 0 ] && echo 0 || echo 1)
fi
for suite in "${units[@]}"; do
  name=$(echo "$suite" | tr '/' '_')
  cp "$logs/cases/$name.log" "$logs/$name.log"
done
if [ $model = 1 ]; then
  cat "$logs/cases/model_library.log" "$logs/cases/dv_unit_model.log" > "$logs/dv_unit_model.log"
fi

# Each suite and case that should leave counters is listed for the coverage report.
if [ -n "$data" ]; then
  manifest=$data/manifest.tsv
  : > "$manifest"
  for name in "${names[@]}"; do
    counters=${data_of[$name]}
    [ -n "$counters" ] || continue
    verdict=passed
    [ "${exit_code[$name]}" -ne 0 ] && verdict=failed
    [ -n "${known_of[$name]:-}" ] && verdict=known
    printf '%s\t%s\t%s\t%s\n' "${counters#"$data"/}" "${exit_code[$name]}" \
      "$(find "$counters" -name '*.dat' | wc -l)" "$verdict" >> "$manifest"
  done
fi

total_pass=0
total_fail=0
total_known=0
status=0
for suite in $suites; do
  name=$(echo "$suite" | tr '/' '_')
  log=$logs/$name.log
  rc=${exit_code[$name]}
  closing=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -z "$closing" ]; then
    echo "ERROR $suite: no closing line (exit $rc), see $log"
    tail -20 "$log"
    status=1
    continue
  fi
  passed=$(echo "$closing" | sed -E 's/^([A-Za-z]+: )?([0-9]+) passed.*/\2/')
  failed=$(echo "$closing" | sed -E 's/^([A-Za-z]+: )?[0-9]+ passed, ([0-9]+) failed.*/\2/')
  if [ "$suite" = dv/tests ]; then
    [ ${#top_messages[@]} -gt 0 ] && printf '%s\n' "${top_messages[@]}"
    unknown_fail=$top_unknown
    suite_known=$top_known
  else
    unknown_fail=0
    suite_known=0
    while read -r _ test_name _; do
      [ -z "$test_name" ] && continue
      unknown_fail=$((unknown_fail + 1))
      echo "FAIL $test_name"
    done < <(grep -E '^FAIL ' "$log")
    # A suite that failed without naming its failures counts as failed.
    if [ "$failed" -gt 0 ] && [ "$unknown_fail" -eq 0 ]; then
      unknown_fail=$failed
    fi
  fi
  if [ "$rc" -ne 0 ] && [ "$failed" -eq 0 ]; then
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
