#!/usr/bin/env bash
# yosys elaboration of each build: no latch, combinational loop, undriven or multiply driven net
set -uo pipefail
cd "$(dirname "$0")/.."
elab_dir=${ELAB_DIR:-build/elab}
mkdir -p "$elab_dir"
export TMPDIR=/tmp
# the flattened enterprise build once crashed yosys in opt_clean; that pass is only a
# cleanup, so it is left out, and the stack is raised for the deep netlist walks
ulimit -s unlimited 2>/dev/null || ulimit -s "$(ulimit -Hs)"

elaborate() {
  local build=$1
  yosys -q -l "$elab_dir/$build.log" -p "
    read_slang -f rtl/$build.f --top grl_top --unroll-limit 100000
    hierarchy -top grl_top
    proc
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    flatten
    check -assert -noinit
  " >/dev/null 2>&1
  echo $? >"$elab_dir/$build.rc"
}

# one build at a time, because the flattened enterprise build alone takes about 12 GB
builds=(client enterprise)
for build in "${builds[@]}"; do
  rm -f "$elab_dir/$build.rc"
  elaborate "$build"
done

status=0
for build in "${builds[@]}"; do
  if [ "$(cat "$elab_dir/$build.rc" 2>/dev/null)" = 0 ]; then
    echo "elab $build: PASS"
  else
    status=1
    echo "elab $build: FAIL"
    grep -i 'warning\|error\|assert\|segmentation' "$elab_dir/$build.log" | head -30
  fi
done
exit $status
