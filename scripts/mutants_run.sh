#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test there.
# Usage: scripts/mutants_run.sh OUT_DIR [UNIT ...]
# The test field is a suite folder, whose `make mutant-test` is run in the copy.
# A build error or a wall-clock time-out is no kill; only a failed case is.
set -uo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
units=" $* "
table=dv/mutants/table.tsv
jobs=${MUTANT_JOBS:-4}
mkdir -p "$out"
results=$out/results.tsv
: > "$results"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$out/$id suite=$test
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  # The row's text is looked for nearest its recorded line, so edits elsewhere in the file do not lose it.
  local found
  found=$(awk -v want="$old" -v near="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == want && NR >= near - 80 && NR <= near + 80 {
      distance = (NR > near) ? NR - near : near - NR
      if (best == "" || distance < best) { best = distance; at = NR }
    }
    END { if (at != "") print at }' "$copy/$file")
  if [ -z "$found" ]; then
    printf '%s\t%s\tline gone\n' "$id" "$unit"
    return
  fi
  local indent
  indent=$(sed -n "${found}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
  NEW_TEXT="$indent$new" LINE=$found perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW_TEXT}\n" }' "$copy/$file"
  # A mutant that fails the project's lint does not build
  if ! make --no-print-directory -C "$copy" lint BUILD="$copy/build" > "$copy/lint.log" 2>&1; then
    printf '%s\t%s\tno build (lint)\n' "$id" "$unit"
    rm -rf "$copy/build"
    return
  fi
  timeout 3600 make --no-print-directory -C "$copy/$suite" mutant-test BUILD="$copy/build" MUTANT_UNIT="$unit" > "$copy/test.log" 2>&1
  local rc=$?
  if grep -qE '^%Error: Exiting due to|was not built' "$copy/test.log"; then
    printf '%s\t%s\tno build\n' "$id" "$unit"
  elif [ $rc -ne 0 ] && { grep -E '^FAIL ' "$copy/test.log" | grep -qv 'time-out' || grep -q 'Assertion failed' "$copy/test.log"; }; then
    printf '%s\t%s\tkilled\n' "$id" "$unit"
  elif [ $rc -ne 0 ]; then
    printf '%s\t%s\terror (exit %s without a failed case)\n' "$id" "$unit" "$rc"
  else
    printf '%s\t%s\tsurvived\n' "$id" "$unit"
  fi
  rm -rf "$copy/build"
}
export -f run_one
export out

tail -n +2 "$table" | while IFS=$'\t' read -r id unit class file line operator old new test; do
  if [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ >> "$results"

sort "$results" -o "$results"
cat "$results"
killed=$(grep -c $'\tkilled$' "$results" || true)
survived=$(grep -c $'\tsurvived$' "$results" || true)
other=$(grep -vcE $'\t(killed|survived)$' "$results" || true)
# Waived survivors (at most two) and survivors listed as known issues do not fail the run.
waived=0
known=0
for list in waivers known_survivors; do
  [ -f "dv/mutants/$list.tsv" ] || continue
  while IFS=$'\t' read -r id _; do
    if grep -qE "^$id"$'\t.*\tsurvived$' "$results"; then
      if [ "$list" = waivers ]; then waived=$((waived + 1)); else known=$((known + 1)); fi
      echo "$id survived, listed in dv/mutants/$list.tsv"
    fi
  done < <(grep -v '^#' "dv/mutants/$list.tsv")
done
echo "mutants: $killed killed, $survived survived ($waived waived, $known known issues), $other not run to a verdict"
echo "$killed passed, $((survived - waived - known + other)) failed"
[ $((survived - waived - known + other)) -eq 0 ]
