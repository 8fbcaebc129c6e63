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

# OPTIMIZATION LEVELS
# An -O level given with -CFLAGS also reaches the model's slow code, where the counter set-up of a
# top-level build took the compiler 39 s per file at -O1 against 6 s at -O0. The level is moved to
# the fast code, and the slow code, which runs once, is compiled without optimization. The set-up
# is then left in one function: splitting every function into 1,000 statements made the top-level
# cases about 20 % slower.
arguments=()
level=""
previous=""
for word in "$@"; do
  if [ "$previous" = -CFLAGS ]; then
    kept=""
    for flag in $word; do
      case $flag in
        -O | -O[0-3sgz] | -Ofast) level=$flag ;;
        *) kept="$kept $flag" ;;
      esac
    done
    if [ -n "$kept" ]; then
      arguments+=(-CFLAGS "${kept# }")
    fi
  elif [ "$word" != -CFLAGS ]; then
    arguments+=("$word")
  fi
  previous=$word
done
if [ -n "$level" ]; then
  arguments+=(-MAKEFLAGS "OPT_FAST=$level" -MAKEFLAGS "OPT_SLOW=-O0")
fi

mkdir -p "$mdir"
bind=$(cd "$mdir" && pwd)/ctg_coverage_bind.sv
echo "bind $top ctg_coverage_dump u_coverage_dump ();" > "$bind"
exec "$verilator" --coverage-line --coverage-user "${arguments[@]}" \
  "$here/ctg_coverage_dump.sv" "$bind" "$here/ctg_coverage_dump.cpp"
