#!/usr/bin/env bash
# yosys elaboration of each build: no latch, combinational loop, undriven or multiply driven net
set -euo pipefail
cd "$(dirname "$0")/.."
elab_dir=${ELAB_DIR:-build/elab}
mkdir -p "$elab_dir"
export TMPDIR=/tmp
# the flattened enterprise build once crashed yosys in opt_clean; that pass is only a
# cleanup, so it is left out, and the stack is raised for the deep netlist walks
ulimit -s unlimited 2>/dev/null || ulimit -s "$(ulimit -Hs)"
status=0
for build in client enterprise; do
  log=$elab_dir/$build.log
  if ! yosys -q -l "$log" -p "
    read_slang -f rtl/$build.f --top grl_top --unroll-limit 100000
    hierarchy -top grl_top
    proc
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    flatten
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
