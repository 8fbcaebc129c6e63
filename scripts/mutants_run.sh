#!/usr/bin/env bash
# Apply each row of the mutant table to a copy of the tree and run the row's one case there.
# Usage: scripts/mutants_run.sh OUT_DIR [ID_OR_UNIT ...]
#
# The test field names one case and the harness that holds it:
#   head:NAME, full:NAME   top-level case on that build (make -C dv/tests mutant-case CASE=head:NAME)
#   unit/SUITE:NAME        unit case (make -C dv/unit/SUITE mutant-case CASE=NAME)
#   formal:NAME            equivalence proof dv/mutants/formal/NAME.sh ORIGINAL COPY WORK
# A failed check, a failed assertion or the cycle watchdog in that case is a kill. A build error,
# a missing case or a wall-clock time-out is no verdict, and no verdict fails the run.
set -uo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
selection=" $* "
root=$(pwd)
table=dv/mutants/table.tsv
cores=$(nproc)
jobs=${MUTANT_JOBS:-$cores}
build_jobs=$(( cores / jobs > 0 ? cores / jobs : 1 ))
case_limit=${MUTANT_CASE_TIMEOUT:-900}
results=$out/results.tsv
: > "$results"

# Every copy compiles through one cache, so only the C++ of the mutated module is compiled again.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Copies build as make test coverage does, through the coverage wrapper and in the same folders
# below their own root, so that they find the objects of the instrumented test run in the cache.
# No counters are written, because CTG_COVERAGE_DIR is left unset.
export VERILATOR=$root/dv/coverage/verilator_cov.sh
unset CTG_COVERAGE_DIR
export out root case_limit build_jobs

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"

  # The row's text is looked for nearest its recorded line, so edits elsewhere in the file do not lose it.
  local found
  found=$(awk -v want="$old" -v near="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == want {
      distance = (NR > near) ? NR - near : near - NR
      if (best == "" || distance < best) { best = distance; at = NR }
    }
    END { if (at != "") print at }' "$copy/$file")
  if [ -z "$found" ]; then
    printf '%s\t%s\t%s\tline gone\t\n' "$id" "$unit" "$test"
    rm -rf "$copy"
    return
  fi
  local indent
  indent=$(sed -n "${found}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
  NEW_TEXT="$indent$new" LINE=$found perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW_TEXT}\n" }' "$copy/$file"

  mkdir -p "$copy/build"

  # LINT
  # The build that holds the file is linted, so a mutant that the project's lint refuses does not build.
  local build
  for build in head full; do
    grep -qxF "$file" "$copy/rtl/$build.f" 2> /dev/null && break
    build=""
  done
  if [ -n "$build" ] && ! make --no-print-directory -C "$copy" "lint-$build" BUILD="$copy/build" \
      > "$copy/lint.log" 2>&1; then
    printf '%s\t%s\t%s\tno build\tlint of the %s build\n' "$id" "$unit" "$test" "$build"
    rm -rf "$copy/build"
    return
  fi

  # ONE CASE
  local kind=${test%%:*} name=${test#*:} suite command rc
  case $kind in
    head | full) suite=dv/tests; name=$test ;;
    unit/*) suite=dv/$kind ;;
    formal) suite="" ;;
    *)
      printf '%s\t%s\t%s\terror\tunknown test kind\n' "$id" "$unit" "$test"
      return
      ;;
  esac
  if [ "$kind" = formal ]; then
    timeout "$case_limit" "$root/dv/mutants/formal/$name.sh" "$root" "$copy" "$copy/build/formal" \
      > "$copy/test.log" 2>&1
    rc=$?
    case $rc in
      0) printf '%s\t%s\t%s\tproved equivalent\t%s\n' "$id" "$unit" "$test" "$(tail -1 "$copy/test.log")" ;;
      1) printf '%s\t%s\t%s\tsurvived\tnot equivalent: %s\n' "$id" "$unit" "$test" "$(tail -1 "$copy/test.log")" ;;
      *) printf '%s\t%s\t%s\terror\tproof exit %s\n' "$id" "$unit" "$test" "$rc" ;;
    esac
    rm -rf "$copy/build"
    return
  fi
  CCACHE_BASEDIR=$copy TEST_TIMEOUT=$case_limit timeout $((case_limit + 1800)) \
    make --no-print-directory -C "$copy/$suite" mutant-case CASE="$name" JOBS="$build_jobs" \
    BUILD="$copy/build/coverage/$(echo "$suite" | tr '/' '_')" > "$copy/test.log" 2>&1
  rc=$?
  local failure closing reason
  failure=$(grep -E '^FAIL ' "$copy/test.log" | head -1)
  reason=$(grep -E '^\s+FAIL ' "$copy/test.log" | tail -1 | sed -E 's/^\s+//')
  closing=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$copy/test.log" | tail -1)
  if grep -qE 'was not built|no such (case|build)|^%Error: Exiting due to' "$copy/test.log"; then
    printf '%s\t%s\t%s\tno build\t%s\n' "$id" "$unit" "$test" "${failure:-see test.log}"
  elif [ $rc -eq 124 ] || grep -q 'wall-clock time-out' <<< "$failure"; then
    printf '%s\t%s\t%s\terror\twall-clock time-out\n' "$id" "$unit" "$test"
  elif [ $rc -ne 0 ] && [ -n "$failure" ]; then
    reason=${reason:-$failure}
    printf '%s\t%s\t%s\tkilled\t%s\n' "$id" "$unit" "$test" "${reason:0:160}"
  elif [ $rc -ne 0 ] && grep -q 'Assertion failed' "$copy/test.log"; then
    printf '%s\t%s\t%s\tkilled\t%s\n' "$id" "$unit" "$test" \
      "$(grep -m1 'Assertion failed' "$copy/test.log" | cut -c1-160)"
  elif [ $rc -ne 0 ]; then
    printf '%s\t%s\t%s\terror\texit %s without a failed case\n' "$id" "$unit" "$test" "$rc"
  elif [ -z "$closing" ] || grep -qE '(^|: )0 passed, 0 failed' <<< "$closing"; then
    printf '%s\t%s\t%s\terror\tthe case did not run\n' "$id" "$unit" "$test"
  else
    printf '%s\t%s\t%s\tsurvived\t%s\n' "$id" "$unit" "$test" "$closing"
  fi
  rm -rf "$copy/build"
}
export -f run_one

# TWO PASSES
# The first row of each harness runs in the first pass, so that its cold build fills the cache
# before the other rows of that harness build side by side and find it warm. Copies that start
# together on one harness would each compile the whole model.
first_pass=$out/first_pass.rows
second_pass=$out/second_pass.rows
: > "$first_pass"
: > "$second_pass"
declare -A harness_seen
while IFS=$'\t' read -r id unit class file line operator old new test; do
  if [ "$selection" != "  " ] && [[ "$selection" != *" $unit "* ]] && [[ "$selection" != *" $id "* ]]; then
    continue
  fi
  harness=${test%%:*}
  pass=$first_pass
  if [ "$harness" != formal ] && [ -n "${harness_seen[$harness]:-}" ]; then
    pass=$second_pass
  fi
  harness_seen[$harness]=1
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test" >> "$pass"
done < <(tail -n +2 "$table")
for pass in "$first_pass" "$second_pass"; do
  xargs -0 -r -n 7 -P "$jobs" bash -c 'run_one "$@"' _ < "$pass" >> "$results"
done
rm -f "$first_pass" "$second_pass"

# SUMMARY
sort "$results" -o "$results"
column -t -s $'\t' "$results"
count() { awk -F'\t' -v want="$1" '$4 == want' "$results" | wc -l; }
killed=$(count killed)
proved=$(count "proved equivalent")
survived=$(count survived)
other=$(awk -F'\t' '$4 != "killed" && $4 != "survived" && $4 != "proved equivalent"' "$results" | wc -l)

# Waived survivors (at most two) and survivors listed as known issues do not fail the run.
waived=0
known=0
for list in waivers known_survivors; do
  [ -f "dv/mutants/$list.tsv" ] || continue
  while IFS=$'\t' read -r id _; do
    if awk -F'\t' -v id="$id" '$1 == id && $4 == "survived"' "$results" | grep -q .; then
      if [ "$list" = waivers ]; then waived=$((waived + 1)); else known=$((known + 1)); fi
      echo "$id survived, listed in dv/mutants/$list.tsv"
    fi
  done < <(grep -v '^#' "dv/mutants/$list.tsv")
done
[ "$waived" -le 2 ] || echo "more than two waived survivors: $waived"
echo "mutants: $killed killed, $proved proved equivalent, $survived survived ($waived waived, $known known issues), $other not run to a verdict"
failed=$((survived - waived - known + other))
[ "$waived" -le 2 ] || failed=$((failed + waived - 2))
echo "$((killed + proved)) passed, $failed failed"
[ "$failed" -eq 0 ]
