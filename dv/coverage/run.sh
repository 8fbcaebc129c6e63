#!/usr/bin/env bash
# Coverage builds of the CI test set and the unit suites, merged and reported per unit.
# Usage: run.sh BUILD_DIR
set -uo pipefail
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
cd "$root"

export VERILATOR=$root/dv/coverage/verilator_cov.sh
export JOBS=${JOBS:-$(nproc)}
slots=${SUITE_JOBS:-$JOBS}
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

suites="dv/tests $(for makefile in dv/unit/*/Makefile; do dirname "$makefile"; done | grep -vx dv/unit/model)"
rm -rf "$build/data" "$build/logs"
mkdir -p "$build/data" "$build/logs"

# SUITES
# Every suite builds into its own folder and writes its counters into its own data folder.
declare -A process
for suite in $suites; do
  name=$(echo "$suite" | tr '/' '_')
  mkdir -p "$build/data/$name"
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do wait -n; done
  CTG_COVERAGE_DIR=$build/data/$name make --no-print-directory -C "$suite" test \
    BUILD="$build/$name" MODEL_BUILD="$build/model" > "$build/logs/$name.log" 2>&1 &
  process[$suite]=$!
  echo "started $suite"
done

# A failed case counts unless the known-issue list names it, because its counters may be missing.
known=$(grep -vE '^\s*(#|$)' dv/tests/known_issues.txt 2> /dev/null | awk '{print $1}')

status=0
for suite in $suites; do
  name=$(echo "$suite" | tr '/' '_')
  wait "${process[$suite]}"
  rc=$?
  closing=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$build/logs/$name.log" | tail -1)
  files=$(find "$build/data/$name" -name '*.dat' | wc -l)
  echo "$suite: exit $rc, ${closing:-no closing line}, $files coverage files"
  if [ "$files" -eq 0 ] || [ -z "$closing" ]; then
    echo "ERROR $suite wrote no coverage data or no closing line, see $build/logs/$name.log"
    status=1
  fi
  while read -r _ case _; do
    [ -n "$case" ] || continue
    if echo "$known" | grep -qx "$case"; then
      echo "  KNOWN ISSUE $case"
    else
      echo "  FAIL $case"
      status=1
    fi
  done < <(grep -E '^FAIL ' "$build/logs/$name.log")
done

# MERGE AND REPORT
find "$build/data" -name '*.dat' > "$build/data_files.txt"
if ! verilator_coverage --write "$build/merged.dat" $(cat "$build/data_files.txt") > "$build/logs/merge.log" 2>&1; then
  echo "ERROR merging coverage, see $build/logs/merge.log"
  exit 1
fi
python3 dv/coverage/report.py "$build/merged.dat" --exclusions dv/coverage/exclusions.tsv \
  --cover-points dv/coverage/cover_points.tsv --out "$build/report.txt" || status=1
cat "$build/report.txt"
exit $status
