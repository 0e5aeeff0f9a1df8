#!/usr/bin/env bash
# yosys elaboration of each build: no latch, combinational loop, undriven or multiply driven net
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab
export TMPDIR=/tmp
status=0
for build in client enterprise; do
  log=build/elab/$build.log
  if ! yosys -q -l "$log" -p "
    read_slang -f rtl/$build.f --top grl_top --unroll-limit 100000
    hierarchy -top grl_top
    proc
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    flatten
    opt_clean
    check -assert -noinit
  " >/dev/null 2>&1; then
    status=1
    echo "elab $build: FAIL"
    grep -i 'warning\|error\|assert' "$log" | head -30
  else
    echo "elab $build: PASS"
  fi
done
exit $status
