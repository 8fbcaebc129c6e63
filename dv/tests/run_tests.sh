#!/usr/bin/env bash
set -u

if [ $# -lt 4 ]; then
  echo "usage: run_tests.sh SEED LOG_DIR --bin BINARY TEST... [--bin BINARY TEST...]"
  exit 2
fi

seed=$1
logs=$2
shift 2
limit=${TEST_TIMEOUT:-3600}

mkdir -p "$logs"
passed=0
failed=0
binary=""
for word in "$@"; do
  if [ "$word" = "--bin" ]; then
    binary=next
    continue
  fi
  if [ "$binary" = "next" ]; then
    binary=$word
    continue
  fi
  test=$word
  log="$logs/$test.$(basename "$binary").log"
  if [ ! -x "$binary" ]; then
    echo "FAIL $test: $binary was not built"
    failed=$((failed + 1))
    continue
  fi
  timeout "$limit" "$binary" --test "$test" --seed "$seed" --out "$logs" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ]; then
    passed=$((passed + 1))
    echo "PASS $test ($(basename "$binary"))"
  else
    failed=$((failed + 1))
    reason="exit $status"
    if [ $status -eq 124 ]; then
      echo "time-out after $limit s" >>"$log"
      reason="wall-clock time-out"
    fi
    echo "FAIL $test ($(basename "$binary"), $reason), last lines of $log:"
    tail -n 30 "$log" | sed 's/^/    /'
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
