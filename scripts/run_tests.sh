#!/usr/bin/env bash
# runs the test targets side by side and counts the results
# targets listed in dv/known_failing.txt are expected to fail and are reported apart
set -uo pipefail
cd "$(dirname "$0")/.."
logs=${LOG_DIR:-build/logs}
mkdir -p "$logs"
known=dv/known_failing.txt
parallel=${TEST_PARALLEL:-6}
limit=${TEST_TIMEOUT:-2400}

run_one() {
  local target=$1
  local log=$logs/$target.log
  local start
  start=$(date +%s)
  timeout --kill-after=30 "$limit" make --no-print-directory "$target" >"$log" 2>&1
  local rc=$?
  [ $rc -eq 124 ] && echo "FAIL $target: no result within $limit s" >>"$log"
  echo "$rc $(($(date +%s) - start))" >"$logs/$target.rc"
}

running=0
for target in "$@"; do
  rm -f "$logs/$target.rc"
  run_one "$target" &
  running=$((running + 1))
  if [ $running -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
expected=0
for target in "$@"; do
  log=$logs/$target.log
  read -r rc seconds <"$logs/$target.rc" || { rc=1; seconds=0; }
  if [ "$rc" -eq 0 ] && [ "$(tail -n 1 "$log")" = "PASS $target" ]; then
    result=pass
  else
    result=fail
  fi
  if grep -q "^$target " "$known" 2>/dev/null; then
    if [ $result = fail ]; then
      expected=$((expected + 1))
      echo "XFAIL $target (${seconds}s, known issue)"
    else
      passed=$((passed + 1))
      echo "XPASS $target (${seconds}s, listed as known failing)"
    fi
  elif [ $result = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $target (${seconds}s)"
  else
    failed=$((failed + 1))
    echo "FAIL  $target (${seconds}s), log $log"
    tail -n 15 "$log" | sed 's/^/    /'
  fi
done
echo "known failing: $expected"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $# -gt 0 ]
