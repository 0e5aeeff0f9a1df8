#!/usr/bin/env bash
# verilator -Wall and slang on each shipped build; any warning fails
set -euo pipefail
cd "$(dirname "$0")/.."
lint_dir=${LINT_DIR:-build/lint}
mkdir -p "$lint_dir"
status=0
bind_tops=$(for file in rtl/bind/*.sv; do echo "--top $(basename "$file" .sv)"; done)
for build in client enterprise; do
  log=$lint_dir/verilator_$build.log
  if ! verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/$build.f --top-module grl_top >"$log" 2>&1; then
    status=1
  fi
  if grep -q '%Warning\|%Error' "$log"; then
    status=1
  fi
  echo "verilator $build: $(grep -c '%Warning\|%Error' "$log" || true) findings"
  log=$lint_dir/slang_$build.log
  if ! slang -f rtl/$build.f -f rtl/sva.f --top grl_top $bind_tops >"$log" 2>&1; then
    status=1
  fi
  if grep -q 'warning:\|error:' "$log"; then
    status=1
  fi
  echo "slang $build: $(grep -c 'warning:\|error:' "$log" || true) findings"
done
if [ "$status" -ne 0 ]; then
  cat $lint_dir/*.log | grep -A3 '%Warning\|%Error\|warning:\|error:' | head -60
  echo "lint: FAIL"
  exit 1
fi
echo "lint: PASS"
