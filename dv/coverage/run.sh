#!/usr/bin/env bash
# Merge the counters of an instrumented test run and report them per unit.
# Usage: run.sh COVERAGE_DIR, the folder that scripts/run_tests.sh fills when COVERAGE=1
set -uo pipefail
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
coverage=${1:?usage: run.sh COVERAGE_DIR}
data=$coverage/data
manifest=$data/manifest.tsv
if [ ! -s "$manifest" ]; then
  echo "ERROR $manifest is missing: the tests did not run with coverage (make test coverage)"
  exit 1
fi

# COUNTERS OF EVERY RUN
# Every unit suite and every top-level case must leave counters. The exception is a case whose
# failure the test run excused as a known issue (verdict known in the manifest), because a run
# stopped by a failed assertion never reaches its final blocks.
status=0
suites=0
cases=0
while IFS=$'\t' read -r entry rc files verdict; do
  case $entry in
    dv_tests/*) cases=$((cases + 1)) ;;
    *) suites=$((suites + 1)) ;;
  esac
  [ "$files" -gt 0 ] && continue
  if [ "$verdict" = known ]; then
    echo "no counters from $entry, a known issue that failed as listed"
  else
    echo "ERROR no counters from $entry (exit $rc)"
    status=1
  fi
done < "$manifest"

# MERGE AND REPORT
find "$data" -name '*.dat' | sort > "$coverage/data_files.txt"
echo "$(wc -l < "$coverage/data_files.txt") coverage files from $suites unit suites and $cases top-level cases"
mapfile -t files < "$coverage/data_files.txt"
if ! verilator_coverage --write "$coverage/merged.dat" "${files[@]}" > "$coverage/merge.log" 2>&1; then
  echo "ERROR merging coverage, see $coverage/merge.log"
  exit 1
fi
python3 dv/coverage/report.py "$coverage/merged.dat" --files "$coverage/data_files.txt" \
  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.tsv \
  --out "$coverage/report.txt" || status=1
cat "$coverage/report.txt"
exit $status
