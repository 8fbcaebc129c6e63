#!/usr/bin/env bash
# Verilator with line, branch and user coverage, and a final-block writer bound to the top.
# Lint runs pass through unchanged.
set -euo pipefail
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
verilator=${CTG_VERILATOR:-verilator}

top=""
mdir=obj_dir
build=0
previous=""
for word in "$@"; do
  case $previous in
    --top-module | --top) top=$word ;;
    --Mdir) mdir=$word ;;
  esac
  case $word in
    --lint-only) exec "$verilator" "$@" ;;
    --exe) build=1 ;;
  esac
  previous=$word
done
if [ -z "$top" ] || [ $build -eq 0 ]; then
  exec "$verilator" "$@"
fi

mkdir -p "$mdir"
bind=$(cd "$mdir" && pwd)/ctg_coverage_bind.sv
echo "bind $top ctg_coverage_dump u_coverage_dump ();" > "$bind"
# The counter set-up is one function of tens of thousands of lines in a top-level build, which
# the compiler takes many minutes over unless it is split.
exec "$verilator" --coverage-line --coverage-user --output-split-cfuncs 1000 "$@" \
  "$here/ctg_coverage_dump.sv" "$bind" "$here/ctg_coverage_dump.cpp"
